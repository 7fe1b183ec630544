#!/usr/bin/env bash
# Run make test targets and add up their result lines
#
# A test prints "FAIL: <case>" for every failed case and ends with a line
# "<area>: N passed, M failed". Cases named in dv/known_failures.txt are
# known issues: they are counted and listed apart and do not fail the run.
set -u
results=$1
shift
mkdir -p "$results"
known_list=dv/known_failures.txt
total_pass=0
total_fail=0
total_known=0
status=0

for target in "$@"; do
  echo "=== $target"
  log="$results/$target.log"
  make --no-print-directory "$target" 2>&1 | tee "$log"
  rc=${PIPESTATUS[0]}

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

echo "known failures: $total_known (see the known-issues list)"
echo "total: $total_pass passed, $total_fail failed"
exit $status
