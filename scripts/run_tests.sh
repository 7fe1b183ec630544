#!/usr/bin/env bash
# Run make test targets and add up their result lines
# Usage: run_tests.sh [-s TARGET]... RESULTS TARGET...
#    or: run_tests.sh -r [-s TARGET]... [-b STEP]... RESULTS TARGET...
#
# The first form runs the targets one after another. With -r the targets
# have already run as steps of make (scripts/run_step.sh), and their logs and
# status files in RESULTS are read in the given order. Cases named in
# dv/known_failures.txt are counted apart and do not fail the run. A target
# given with -s prints no result line and counts by its exit code. A step
# given with -b builds for other targets and counts only when it failed.
set -u
report=""
status_only=" "
builds=()
while getopts "rs:b:" option; do
  case $option in
    r) report=yes ;;
    s) status_only+="$OPTARG " ;;
    b) builds+=("$OPTARG") ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
results=$1
shift
mkdir -p "$results"
known_list=dv/known_failures.txt
total_pass=0
total_fail=0
total_known=0
status=0

# Count one failure of a step that gave no usable result
fail_step() {
  echo "FAIL: $1 ($2)"
  total_fail=$((total_fail + 1))
  status=1
}

# Read how a step ended: exit code, wall and CPU seconds and done, timeout
# or stopped; a step with no status file never finished
read_status() {
  rc=""
  seconds=0
  cpu=0
  how=""
  limit=""
  if [[ -f $results/$1.status ]]; then
    read -r rc seconds cpu how limit < "$results/$1.status"
  fi
}

# Describe a step that did not end by itself, or return false
unfinished() {
  if [[ -z $rc ]]; then
    if [[ -f $results/$1.started ]]; then
      echo "still running when the run was stopped"
    else
      echo "never started"
    fi
  elif [[ $how == timeout ]]; then
    echo "timed out at its limit of $limit s"
  elif [[ $how == stopped ]]; then
    echo "stopped from outside after $seconds s"
  else
    return 1
  fi
}

# Builds for other targets: a failed one counts, a good one only shows its time
for step in "${builds[@]}"; do
  read_status "$step"
  if why=$(unfinished "$step"); then
    echo "=== $step (${seconds} s, CPU ${cpu} s)"
    tail -n 40 "$results/$step.log" 2> /dev/null
    fail_step "$step" "$why"
  elif [[ $rc != 0 ]]; then
    echo "=== $step (${seconds} s, CPU ${cpu} s)"
    tail -n 40 "$results/$step.log"
    fail_step "$step" "exit code $rc"
  fi
done

for target in "$@"; do
  log="$results/$target.log"
  if [[ -n $report ]]; then
    read_status "$target"
    echo "=== $target (${seconds} s, CPU ${cpu} s)"
    cat "$log" 2> /dev/null
    if why=$(unfinished "$target"); then
      fail_step "$target" "$why"
      continue
    fi
  else
    echo "=== $target"
    make --no-print-directory "$target" 2>&1 | tee "$log"
    rc=${PIPESTATUS[0]}
  fi

  # Count a check without result line by its exit code
  if [[ $status_only == *" $target "* ]]; then
    if ((rc == 0)); then
      total_pass=$((total_pass + 1))
    else
      fail_step "$target" "exit code $rc"
    fi
    continue
  fi

  # Take the last result line of the target
  line=$(grep -oE '[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [[ -z "$line" ]]; then
    echo "$target: no result line (exit code $rc), counted as one failure"
    total_fail=$((total_fail + 1))
    status=1
    continue
  fi
  read -r pass _ fail _ <<< "${line//,/}"

  # Split failed cases into known issues and new failures
  known=0
  while read -r name; do
    [[ -n "$name" ]] || continue
    if [[ -f $known_list ]] && grep -qxF "$name" <(grep -v '^#' "$known_list"); then
      echo "$target: known failure $name"
      known=$((known + 1))
    fi
  done < <(sed -n 's/^FAIL: *\([^ ]*\).*/\1/p' "$log" | sort -u)
  new_fail=$((fail - known))
  ((new_fail < 0)) && new_fail=0

  if [[ $rc -ne 0 && $new_fail -eq 0 && $known -eq 0 ]]; then
    echo "$target: exit code $rc with no failed case, counted as one failure"
    new_fail=1
  fi
  total_pass=$((total_pass + pass))
  total_fail=$((total_fail + new_fail))
  total_known=$((total_known + known))
  ((new_fail == 0)) || status=1
done

# Print when every step started and ended, for the critical path, and its
# wall and CPU time
if [[ -n $report ]]; then
  first=""
  for step in "${builds[@]}" "$@"; do
    [[ -f $results/$step.started ]] || continue
    read -r begin < "$results/$step.started"
    [[ -z $first || $begin -lt $first ]] && first=$begin
  done
  echo "step times (start and end after the first start, wall, CPU; s):"
  cpu_total=0
  last=0
  for step in "${builds[@]}" "$@"; do
    read_status "$step"
    begin=""
    [[ -f $results/$step.started ]] && read -r begin < "$results/$step.started"
    if [[ -z $begin ]]; then
      printf '  %-24s never started\n' "$step"
      continue
    fi
    if [[ -z $rc ]]; then
      printf '  %-24s %5d     -     -      -  still running\n' "$step" $((begin - first))
      continue
    fi
    end=$((begin - first + seconds))
    ((end > last)) && last=$end
    cpu_total=$((cpu_total + cpu))
    printf '  %-24s %5d %5d %5d %6d%s\n' "$step" $((begin - first)) "$end" "$seconds" "$cpu" \
      "$([[ $how == done ]] || echo "  $how")"
  done
  echo "steps: last end at $last s, CPU $cpu_total s in all"
fi

echo "known failures: $total_known (see the known-issues list)"
echo "total: $total_pass passed, $total_fail failed"
exit $status
