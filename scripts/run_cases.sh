#!/usr/bin/env bash
# Run the cases of one or more test programs in parallel
# Usage: run_cases.sh LOGDIR JOBS TIMEOUT [-f CASE]... [-a CASE:BEFORE]...
#          [-l CASE:TIMEOUT]... [-b CASE:BINARY]... [-o CASE]... [-x CASE]...
#          AREA:BINARY... [-- ARG...]
#    or: run_cases.sh BINARY AREA LOGDIR JOBS TIMEOUT [-x CASE]... [-o CASE]... [ARG]...
#
# Every case becomes a rule of a makefile written into LOGDIR, and make runs
# them. Under a calling make the cases take their slots from its jobserver,
# otherwise make runs JOBS at a time. -b runs a case of an area on another
# build of the same program, and the case still counts under its area.
set -u
script=$(cd "$(dirname "$0")" && pwd)/$(basename "$0")

# Run one case into its log and note its exit code, time, how it ended and
# its limit. The generated makefile calls this with --one; it always succeeds.
if [[ ${1:-} == --one ]]; then
  logs=$2
  limit=$3
  name=$4
  binary=$5
  shift 5
  start=$SECONDS
  stopped=""
  timeout -k 10 "$limit" "$binary" "+test=$name" "$@" > "$logs/$name.log" 2>&1 &
  child=$!
  trap 'stopped=stopped; kill -TERM "$child" 2> /dev/null' TERM INT HUP
  wait "$child" 2> /dev/null
  rc=$?
  if [[ -n $stopped ]]; then
    wait "$child" 2> /dev/null
    last=$?
    ((last == 127)) || rc=$last
  fi
  how=${stopped:-done}
  [[ -z $stopped ]] && ((rc == 124 || rc == 137)) && how=timeout
  seconds=$((SECONDS - start))
  echo "$rc $seconds $how $limit" > "$logs/$name.rc"

  # Report progress with the case's own verdict
  if [[ $how == timeout ]]; then
    echo "case $name: timed out after $limit s"
  elif [[ $how == stopped ]]; then
    echo "case $name: stopped from outside after $seconds s"
  elif grep -qE "^pass: $name " "$logs/$name.log"; then
    echo "case $name: pass ($seconds s)"
  else
    echo "case $name: FAIL ($seconds s, exit code $rc)"
  fi
  exit 0
fi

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
declare -A limit_of
only=" "
skip=" "
declare -A after
declare -A build_of
areas=()
while (($#)); do
  case $1 in
    -f) first+=("$2"); shift 2 ;;
    -a) after[${2%%:*}]=${2#*:}; shift 2 ;;
    -l) limit_of[${2%%:*}]=${2#*:}; shift 2 ;;
    -b) build_of[${2%%:*}]=${2#*:}; shift 2 ;;
    -o) only+="$2 "; shift 2 ;;
    -x) skip+="$2 "; shift 2 ;;
    --) shift; break ;;
    *) areas+=("$1"); shift ;;
  esac
done
mkdir -p "$logs"
logs=$(cd "$logs" && pwd)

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
    binary_of[$name]=$(cd "$(dirname "$binary")" && pwd)/$(basename "$binary")
    area_of[$name]=$area
    cases+=("$name")
    count=$((count + 1))
  done < <(timeout -k 10 120 "$binary" +list)
  if ((count == 0)); then
    echo "FAIL: ${area}_list (no case to run)"
    echo "$area: 0 passed, 1 failed"
    status=1
  fi
done

# Cases that run on another build of their program
for name in "${!build_of[@]}"; do
  [[ -n ${binary_of[$name]:-} ]] || continue
  binary=${build_of[$name]}
  binary_of[$name]=$(cd "$(dirname "$binary")" && pwd)/$(basename "$binary")
  echo "cases: $name runs on $binary"
done

# Start the named long cases first, then the rest in list order
order=()
for name in "${first[@]}"; do
  [[ -n ${binary_of[$name]:-} ]] && order+=("$name")
done
for name in "${cases[@]}"; do
  [[ " ${first[*]} " == *" $name "* ]] || order+=("$name")
done

# Share the calling make's jobserver, or run JOBS at a time without one. A
# smaller JOBS than the shared pool holds is kept by chaining the cases into
# JOBS lanes.
pool=""
if [[ ${MAKEFLAGS:-} == *--jobserver-auth=* ]]; then
  for word in $MAKEFLAGS; do
    [[ $word =~ ^-j([0-9]+)$ ]] && pool=${BASH_REMATCH[1]}
  done
  parallel=()
  lanes=0
  ((jobs < ${pool:-0})) && lanes=$jobs
  echo "cases: running ${#order[@]} cases in the calling make's ${pool:-shared} job slots${pool:+, at most $jobs at a time}"
else
  parallel=(-j "$jobs")
  lanes=0
  echo "cases: running ${#order[@]} cases, $jobs at a time"
fi

# Write one rule per case. A case named with -a waits for the other case
# when that one runs.
makefile=$logs/cases.mk
arguments=""
for word in "$@"; do
  arguments+=" $(printf '%q' "$word")"
done
{
  echo "# Cases of this run, one rule each"
  echo "RUN := $script --one $logs"
  echo ".PHONY: all"
  printf 'all:'
  for name in "${order[@]}"; do
    printf ' %s' "$logs/$name.rc"
  done
  echo
  index=0
  for name in "${order[@]}"; do
    prerequisites=""
    before=${after[$name]:-}
    if [[ -n $before && -n ${binary_of[$before]:-} ]]; then
      prerequisites+=" $logs/$before.rc"
    fi
    if ((lanes > 0 && index >= lanes)); then
      prerequisites+=" $logs/${order[index - lanes]}.rc"
    fi
    echo "$logs/$name.rc:${prerequisites:+ |$prerequisites}"
    echo "	@\$(RUN) ${limit_of[$name]:-$limit} $name ${binary_of[$name]}${arguments//\$/\$\$}"
    index=$((index + 1))
  done
} > "$makefile"

# Run the cases; every rule succeeds, so a failed make means a broken run
for name in "${order[@]}"; do
  rm -f "$logs/$name.rc"
done
if ((${#order[@]})); then
  make --no-print-directory -f "$makefile" "${parallel[@]}" all || status=1
fi

# Print the logs in list order and add up the results per area. A case that
# stops before its result line fails under its own name.
for entry in "${areas[@]}"; do
  area=${entry%%:*}
  passed=0
  failed=0
  for name in "${cases[@]}"; do
    [[ ${area_of[$name]} == "$area" ]] || continue
    log=$logs/$name.log
    rc=""
    how=""
    case_limit=""
    [[ -f $logs/$name.rc ]] && read -r rc _ how case_limit < "$logs/$name.rc"
    [[ -f $log ]] && grep -vE "^$area: [0-9]+ passed, [0-9]+ failed$" "$log"
    line=""
    [[ -f $log ]] && line=$(grep -E "^$area: [0-9]+ passed, [0-9]+ failed$" "$log" | tail -n 1)
    if [[ -z $rc ]]; then
      echo "FAIL: $name (did not run to its end)"
      failed=$((failed + 1))
      continue
    fi
    if [[ $how == timeout ]]; then
      echo "FAIL: $name (timed out after $case_limit s)"
      failed=$((failed + 1))
      continue
    fi
    if [[ $how == stopped ]]; then
      echo "FAIL: $name (stopped from outside)"
      failed=$((failed + 1))
      continue
    fi
    if [[ -z $line ]]; then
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
  seconds=0
  [[ -f $logs/$name.rc ]] && read -r _ seconds _ < "$logs/$name.rc"
  echo "$seconds $name"
done | sort -rn | head -n 10 | sed 's/^/  /'
exit $status
