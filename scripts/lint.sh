#!/usr/bin/env bash
# Lint builds in parallel
# Usage: lint.sh verilator|slang JOBS LOGDIR LIST:TOP:DEFINES...
set -u
tool=$1
jobs=$2
logs=$3
shift 3
mkdir -p "$logs"
rm -f "$logs"/*.log "$logs"/*.rc

# Lint one build into its log
lint_one() {
  local index=$1 entry=$2 list top defines names
  IFS=: read -r list top defines <<< "$entry"
  {
    echo "lint: $tool $list --top $top $defines"
    if [[ $tool == verilator ]]; then
      ${VERILATOR:-verilator} --lint-only -Wall -f "$list" --top-module "$top" $defines
    else
      names=${defines#+define+}
      ${SLANG:-slang} -q -f "$list" --top "$top" ${names:+-D${names//+/ -D}}
    fi
  } > "$logs/$index.log" 2>&1
  echo $? > "$logs/$index.rc"
}

# Run the builds, at most $jobs at a time
index=0
for entry in "$@"; do
  while (($(jobs -rp | wc -l) >= jobs)); do
    wait -n
  done
  index=$((index + 1))
  lint_one "$index" "$entry" &
done
wait

passed=0
failed=0
for ((index = 1; index <= $#; index++)); do
  cat "$logs/$index.log"
  if [[ $(cat "$logs/$index.rc" 2> /dev/null) == 0 ]]; then
    passed=$((passed + 1))
  else
    echo "FAIL: lint_${tool}_$index ($(head -n 1 "$logs/$index.log" | cut -d' ' -f3-))"
    failed=$((failed + 1))
  fi
done
echo "lint-$tool: $passed passed, $failed failed"
((failed == 0))
