#!/usr/bin/env bash
# Run the cases of one or more test binaries in parallel
# Usage: run_cases.sh LOGDIR JOBS TIMEOUT [-f CASE]... [-a CASE:BEFORE]...
#          [-o CASE]... [-x CASE]... AREA:BINARY... [-- ARG...]
#    or: run_cases.sh BINARY AREA LOGDIR JOBS TIMEOUT [-x CASE]... [-o CASE]... [ARG]...
set -u
source "$(dirname "$0")/jobserver.sh"

# Older form: BINARY AREA LOGDIR JOBS TIMEOUT [-x CASE]... [-o CASE]... [ARG]...
if [[ -f $1 && -x $1 ]]; then
  binary=$1
  area=$2
  set -- "$3" "$4" "$5" "${@:6}"
  options=("$1" "$2" "$3")
  shift 3
  while (($#)) && [[ $1 == -o || $1 == -x ]]; do
    options+=("$1" "$2")
    shift 2
  done
  set -- "${options[@]}" "$area:$binary" -- "$@"
fi
logs=$1
jobs=$2
limit=$3
shift 3
first=()
only=" "
skip=" "
declare -A after
areas=()
while (($#)); do
  case $1 in
    -f) first+=("$2"); shift 2 ;;
    -a) after[${2%%:*}]=${2#*:}; shift 2 ;;
    -o) only+="$2 "; shift 2 ;;
    -x) skip+="$2 "; shift 2 ;;
    --) shift; break ;;
    *) areas+=("$1"); shift ;;
  esac
done
mkdir -p "$logs"

# List the cases of every binary. -o keeps only the named ones, -x leaves
# the named ones out. A binary that lists no case fails under its area.
declare -A binary_of area_of
cases=()
status=0
for entry in "${areas[@]}"; do
  area=${entry%%:*}
  binary=${entry#*:}
  count=0
  while read -r name; do
    [[ -n $name ]] || continue
    [[ $skip == *" $name "* ]] && continue
    [[ $only != " " && $only != *" $name "* ]] && continue
    binary_of[$name]=$binary
    area_of[$name]=$area
    cases+=("$name")
    count=$((count + 1))
  done < <("$binary" +list)
  if ((count == 0)); then
    echo "FAIL: ${area}_list (no case to run)"
    echo "$area: 0 passed, 1 failed"
    status=1
  fi
done

# Start the named long cases first, then the rest in list order
order=()
for name in "${first[@]}"; do
  [[ -n ${binary_of[$name]:-} ]] && order+=("$name")
done
for name in "${cases[@]}"; do
  [[ " ${first[*]} " == *" $name "* ]] || order+=("$name")
done
echo "cases: running ${#order[@]} cases, $jobs at a time"

# Run one case into its log and note its exit code and time
run_case() {
  local name=$1 start=$SECONDS
  shift
  timeout "$limit" "${binary_of[$name]}" "+test=$name" "$@" > "$logs/$name.log" 2>&1
  echo "$? $((SECONDS - start))" > "$logs/$name.rc"
}

# A case waits for the case named after it with -a, if that one runs
ready() {
  local before=${after[$1]:-}
  [[ -z $before || -z ${binary_of[$before]:-} || -f $logs/$before.rc ]]
}

# Start the cases, at most $jobs at a time and within the make jobserver.
# The case in the own slot frees it when it finishes. With nothing running
# and nothing ready, the first waiting case starts anyway.
for name in "${order[@]}"; do
  rm -f "$logs/$name.rc"
done
jobserver_open
pending=("${order[@]}")
running=0
own_case=""
while ((${#pending[@]})); do
  chosen=""
  if ((running < jobs)); then
    for index in "${!pending[@]}"; do
      if ready "${pending[$index]}" || ((running == 0)); then
        chosen=$index
        break
      fi
    done
  fi
  if [[ -z $chosen ]]; then
    wait -n
    running=$((running - 1))
    continue
  fi
  name=${pending[$chosen]}
  unset "pending[$chosen]"
  pending=("${pending[@]}")

  # Take the own slot or a token, whichever comes first
  while :; do
    [[ -n $own_case && -f $logs/$own_case.rc ]] && own_case=""
    [[ -z $own_case ]] && break
    jobserver_try && break
  done
  if [[ -z $own_case ]]; then
    own_case=$name
    jobserver_run "" run_case "$name" "$@" &
  else
    jobserver_run "$jobserver_token" run_case "$name" "$@" &
  fi
  running=$((running + 1))
done
wait

# Print the logs in list order and add up the results per area. A case that
# stops before its result line fails under its own name.
for entry in "${areas[@]}"; do
  area=${entry%%:*}
  passed=0
  failed=0
  for name in "${cases[@]}"; do
    [[ ${area_of[$name]} == "$area" ]] || continue
    log=$logs/$name.log
    grep -vE "^$area: [0-9]+ passed, [0-9]+ failed$" "$log"
    line=$(grep -E "^$area: [0-9]+ passed, [0-9]+ failed$" "$log" | tail -n 1)
    if [[ -z $line ]]; then
      read -r rc _ < "$logs/$name.rc"
      echo "FAIL: $name (no result line, exit code $rc)"
      failed=$((failed + 1))
      continue
    fi
    set -- ${line//,/}
    passed=$((passed + $2))
    failed=$((failed + $4))
  done
  echo "$area: $passed passed, $failed failed"
  ((failed == 0)) || status=1
done

# List the slowest cases, to choose the ones to start first
echo "cases: slowest ten (s)"
for name in "${cases[@]}"; do
  read -r _ seconds < "$logs/$name.rc"
  echo "$seconds $name"
done | sort -rn | head -n 10 | sed 's/^/  /'
exit $status
