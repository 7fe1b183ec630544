#!/usr/bin/env bash
# Run make test targets and add up their result lines
# Usage: run_tests.sh [-j JOBS] [-s TARGET]... RESULTS TARGET...

# Cases named in dv/known_failures.txt are counted apart and do not fail the
# run. A target given with -s prints no result line and counts by its exit code.
set -u
source "$(dirname "$0")/jobserver.sh"
jobs=1
status_only=" "
while getopts "j:s:" option; do
  case $option in
    j) jobs=$OPTARG ;;
    s) status_only+="$OPTARG " ;;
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
run_start=$SECONDS

# Seconds from the m and s form of the shell's times builtin
to_seconds() {
  local minutes=${1%%m*} rest=${1#*m}
  echo "$minutes ${rest%s}" | awk '{ printf "%d", $1 * 60 + $2 + 0.5 }'
}

# Run one target into its log and note its exit code, wall time and the CPU
# time of all its processes
run_target() {
  local target=$1 log=$results/$1.log start=$SECONDS rc user system
  make --no-print-directory "$target" > "$log" 2>&1
  rc=$?
  # A pipe would run times in a child shell with no finished children
  times > "$results/$target.times"
  read -r user system < <(tail -n 1 "$results/$target.times")
  echo "$rc $((SECONDS - start)) $(($(to_seconds "$user") + $(to_seconds "$system")))" \
    > "$results/$target.status"
}

# Report every target that has finished since the last call
report_finished() {
  local target rc seconds
  for target in "$@"; do
    if [[ -f $results/$target.status && ! -f $results/$target.reported ]]; then
      read -r rc seconds cpu < "$results/$target.status"
      echo "finished $target in ${seconds} s, CPU ${cpu} s (exit code $rc)"
      : > "$results/$target.reported"
      [[ $target == "$own_target" ]] && own_target=""
    fi
  done
}

# Start the targets, at most $jobs at a time and within the make jobserver.
# The target in the own slot frees it when it finishes.
if ((jobs > 1)); then
  rm -f "$results"/*.status "$results"/*.times "$results"/*.reported
  jobserver_open
  running=0
  own_target=""
  for target in "$@"; do
    if ((running >= jobs)); then
      wait -n
      running=$((running - 1))
      report_finished "$@"
    fi

    # Take the own slot or a token, whichever comes first
    while [[ -n $own_target ]]; do
      jobserver_try && break
      report_finished "$@"
    done
    echo "started $target"
    if [[ -z $own_target ]]; then
      own_target=$target
      jobserver_run "" run_target "$target" &
    else
      jobserver_run "$jobserver_token" run_target "$target" &
    fi
    running=$((running + 1))
  done
  while ((running > 0)); do
    wait -n
    running=$((running - 1))
    report_finished "$@"
  done
  rm -f "$results"/*.reported
fi

for target in "$@"; do
  log="$results/$target.log"
  if ((jobs > 1)); then
    read -r rc seconds cpu < "$results/$target.status" || { rc=1; seconds=0; cpu=0; }
    echo "=== $target (${seconds} s, CPU ${cpu} s)"
    cat "$log"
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
      echo "FAIL: $target (exit code $rc)"
      total_fail=$((total_fail + 1))
      status=1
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

# Print the wall and CPU time of every target once more, for the CI log
if ((jobs > 1)); then
  echo "target times (wall, CPU):"
  for target in "$@"; do
    read -r rc seconds cpu < "$results/$target.status" || { seconds=0; cpu=0; }
    printf '  %-20s %5d s %6d s\n' "$target" "$seconds" "$cpu"
  done
  echo "total wall time: $((SECONDS - run_start)) s"
fi

echo "known failures: $total_known (see the known-issues list)"
echo "total: $total_pass passed, $total_fail failed"
exit $status
