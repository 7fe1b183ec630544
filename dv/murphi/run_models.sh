#!/usr/bin/env bash
# Ordering model runs
#
# Usage: run_models.sh BUILD_DIR [checks|faults]
# "checks" (default) runs every configuration that must pass. "faults" runs
# the models with one rule switched back to the unsafe form and passes only
# if each run finds its counterexample.

set -u

build=${1:?build directory}
mode=${2:-checks}
here=$(cd "$(dirname "$0")" && pwd)
limit=${MODEL_TIMEOUT:-300}

if ! command -v rumur >/dev/null 2>&1; then
  echo "model: rumur not found (install the rumur package)" >&2
  exit 1
fi
cc=${CC:-cc}
mkdir -p "$build"

passed=0
failed=0

# name model expect rumur-options settings...
run() {
  local name=$1 model=$2 expect=$3 options=$4
  shift 4
  local source="$build/$name.m"
  cp "$here/$model" "$source"

  # apply the configuration to the constant block
  local setting key value
  for setting in "$@"; do
    key=${setting%%=*}
    value=${setting#*=}
    if ! grep -q "^  $key: " "$source"; then
      echo "model: $name: no constant $key in $model" >&2
      failed=$((failed + 1))
      return
    fi
    sed -i "s/^  $key: [^;]*;/  $key: $value;/" "$source"
  done

  echo "model: $name: generating and compiling the verifier"
  # shellcheck disable=SC2086
  if ! rumur $options "$source" -o "$build/$name.c" >"$build/$name.gen.log" 2>&1 ||
    ! "$cc" -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread >"$build/$name.cc.log" 2>&1; then
    echo "model: $name: FAIL (verifier did not build, see $build/$name.gen.log)"
    failed=$((failed + 1))
    return
  fi

  echo "model: $name: exploring"
  local start end status summary found
  start=$(date +%s)
  timeout "$limit" "$build/$name" >"$build/$name.log" 2>&1
  status=$?
  end=$(date +%s)
  summary=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$build/$name.log" | tail -1 | sed 's/^[[:space:]]*//')

  if [ "$status" -eq 124 ]; then
    echo "model: $name: FAIL (no result within ${limit} s)"
    failed=$((failed + 1))
    return
  fi
  if grep -q 'No error found' "$build/$name.log"; then
    found=no
  elif grep -q 'error(s) found' "$build/$name.log"; then
    found=yes
  else
    echo "model: $name: FAIL (verifier ended without a result, status $status)"
    failed=$((failed + 1))
    return
  fi

  if [ "$expect" = pass ] && [ "$found" = no ]; then
    echo "model: $name: PASS, $summary (wall $((end - start)) s)"
    passed=$((passed + 1))
  elif [ "$expect" = fail ] && [ "$found" = yes ]; then
    echo "model: $name: PASS, counterexample found: $(grep -m1 -E 'Assertion failed|Invariant .* failed|deadlock' "$build/$name.log" | sed 's/^[[:space:]]*//')"
    passed=$((passed + 1))
  else
    echo "model: $name: FAIL (expected $expect, see $build/$name.log)"
    grep -m1 -E 'Assertion failed|Invariant .* failed|deadlock' "$build/$name.log" | sed 's/^/    /'
    failed=$((failed + 1))
  fi
}

messages=zf_messages.m
pipe=zf_tag_pipe.m
c_only="IDS=1 RUNS=1 STORE_OPS=1"
block0_only="OTHER_READS=false OTHER_WRITES=false"

# configurations that must pass
merge="$c_only SEGMENTS=9 MSHRS=1 REQS=4 $block0_only CLEAN=false GLOBAL_VICTIMS=false"
storeback="$c_only SEGMENTS=9 MSHRS=2 REQS=3 $block0_only CLEAN=false GLOBAL_VICTIMS=false"
collide="$c_only SEGMENTS=9 MSHRS=2 REQS=2 OTHER_WRITES=false RECOMPRESSION=false CLEAN=false GLOBAL_VICTIMS=false"
evict="$c_only SEGMENTS=9 MSHRS=1 REQS=2 OTHER_WRITES=false"
pressure="$c_only ENTRIES=2 SEGMENTS=8 MSHRS=1 REQS=2 OTHER_WRITES=false CLEAN=false"
store="IDS=1 VARIANT_U=true SEGMENTS=9 MSHRS=1 REQS=2 $block0_only RECOMPRESSION=false EVICT_ANY=true META_EVICT_ANY=true STORE_OPS=3"

case $mode in
  checks)
    run messages_merge "$messages" pass "" $merge
    run messages_storeback "$messages" pass "" $storeback
    run messages_collide "$messages" pass "" $collide
    run messages_evict "$messages" pass "" $evict
    run messages_pressure "$messages" pass "" $pressure
    run messages_store_u "$messages" pass "" $store
    run tag_pipe "$pipe" pass "" REQUEST_BUDGET=4
    ;;
  faults)
    run fault_mshr_first "$messages" fail "" $storeback MSHR_FIRST=false
    run fault_seal "$messages" fail "" $merge SEAL_MSHR=false
    run fault_miss_table "$messages" fail "" $evict MISS_CHECKS_TABLE=false
    run fault_refuse_in_table "$messages" fail "" $evict REFUSE_IN_TABLE=false
    run fault_pause "$messages" fail "" $pressure PAUSE_WHEN_EMPTY=false
    run fault_store_order "$messages" fail "" $store STORE_WRITE_ORDER=false
    run fault_replay "$pipe" fail "" REPLAY_ENTERS_READ=false
    run fault_mshr_view "$pipe" fail "" MSHR_VIEW_AT_WRITE=false
    run fault_table_view "$pipe" fail "" TABLE_VIEW_AT_WRITE=false
    run fault_pending_view "$pipe" fail "" PENDING_VIEW_AT_WRITE=false
    ;;
  *)
    echo "model: unknown mode $mode" >&2
    exit 2
    ;;
esac

echo "model: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
