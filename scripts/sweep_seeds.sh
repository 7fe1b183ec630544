#!/usr/bin/env bash
# Seed sweep of test cases
# Usage: sweep_seeds.sh [-j JOBS] [-t TIMEOUT] [-o LOGDIR] BINARY CASE[,CASE...] FIRST LAST
#
# Runs every case given on seeds FIRST to LAST of one test program, JOBS runs
# at a time, and prints one line per run as it ends and a count per case.
# Exits 1 when a run fails, times out or ends without its own verdict.
set -u

jobs=2
limit=1800
logs=""
while getopts "j:t:o:" option; do
  case $option in
    j) jobs=$OPTARG ;;
    t) limit=$OPTARG ;;
    o) logs=$OPTARG ;;
    *) sed -n '3p' "$0" >&2; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
if (($# != 4)); then
  sed -n '3p' "$0" >&2
  exit 2
fi
binary=$1
cases=$2
first=$3
last=$4
if [[ ! -x $binary ]]; then
  echo "sweep: no test program at $binary" >&2
  exit 2
fi
[[ -n $logs ]] || logs=$(dirname "$binary")/sweep
mkdir -p "$logs"

# Run one case on one seed and print its verdict line
run_one() {
  local name=$1 seed=$2
  local log=$logs/$name.seed$seed.log
  local start=$SECONDS
  ZF_TOP_OUT=$logs timeout -k 10 "$limit" "$binary" "+test=$name" "+seed=$seed" > "$log" 2>&1
  local rc=$?
  local seconds=$((SECONDS - start))
  local verdict
  if ((rc == 124 || rc == 137)); then
    verdict="timeout"
  elif grep -qE "^pass: $name " "$log" && ((rc == 0)); then
    verdict="pass"
  else
    verdict="FAIL"
  fi
  echo "$verdict $name seed $seed ($seconds s, exit code $rc, $log)"
}
export -f run_one
export binary logs limit

# Run every case and seed
results=$logs/results.$$
IFS=, read -r -a names <<< "$cases"
for name in "${names[@]}"; do
  for ((seed = first; seed <= last; ++seed)); do
    echo "$name $seed"
  done
done | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1"' | tee "$results"

# Count per case
failed=0
for name in "${names[@]}"; do
  runs=$((last - first + 1))
  passed=$(grep -c "^pass $name seed " "$results")
  seen=$(grep -c " $name seed " "$results")
  bad=$((runs - passed))
  ((seen == runs)) || echo "sweep: $name has $((runs - seen)) runs without a verdict line"
  failed=$((failed + bad))
  echo "sweep: $name seeds $first to $last: $passed passed, $bad failed"
done
rm -f "$results"
((failed == 0))
