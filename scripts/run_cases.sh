#!/usr/bin/env bash
# Run the cases of one test binary in parallel
# Usage: run_cases.sh BINARY AREA LOGDIR JOBS TIMEOUT [-x CASE]... [-o CASE]... [ARG]...
set -u
binary=$1
area=$2
logs=$3
jobs=$4
limit=$5
shift 5
only=" "
skip=" "
while (($#)); do
  case $1 in
    -o) only+="$2 "; shift 2 ;;
    -x) skip+="$2 "; shift 2 ;;
    *) break ;;
  esac
done
mkdir -p "$logs"

# Pick the cases: -o keeps only the named ones, -x leaves the named ones out
cases=()
while read -r name; do
  [[ -n $name ]] || continue
  [[ $skip == *" $name "* ]] && continue
  [[ $only != " " && $only != *" $name "* ]] && continue
  cases+=("$name")
done < <("$binary" +list)
if ((${#cases[@]} == 0)); then
  echo "FAIL: ${area}_list (no case to run)"
  echo "$area: 0 passed, 1 failed"
  exit 1
fi
echo "$area: running ${#cases[@]} cases, $jobs at a time"

# Run one case into its log
run_case() {
  timeout "$limit" "$binary" "+test=$1" "${@:2}" > "$logs/$1.log" 2>&1
  echo $? > "$logs/$1.rc"
}

for name in "${cases[@]}"; do
  rm -f "$logs/$name.rc"
  while (($(jobs -rp | wc -l) >= jobs)); do
    wait -n
  done
  run_case "$name" "$@" &
done
wait

# Print the logs in list order and add up the results. A case that stops
# before its result line fails under its own name.
passed=0
failed=0
for name in "${cases[@]}"; do
  grep -vE "^$area: [0-9]+ passed, [0-9]+ failed$" "$logs/$name.log"
  line=$(grep -E "^$area: [0-9]+ passed, [0-9]+ failed$" "$logs/$name.log" | tail -n 1)
  if [[ -z $line ]]; then
    echo "FAIL: $name (no result line, exit code $(cat "$logs/$name.rc"))"
    failed=$((failed + 1))
    continue
  fi
  set -- ${line//,/}
  passed=$((passed + $2))
  failed=$((failed + $4))
done
echo "$area: $passed passed, $failed failed"
((failed == 0))
