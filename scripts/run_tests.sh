#!/usr/bin/env bash
# Builds and runs every unit and top-level test, in parallel, and prints one summary line.
# Usage: scripts/run_tests.sh [unit|top|all] [name filter regex]
set -u
cd "$(dirname "$0")/.."

scope=${1:-all}
filter=${2:-.}
build=${BUILD:-build}
jobs=${TEST_JOBS:-$(nproc)}
results="$build/results"
rm -rf "$results"
mkdir -p "$results"

known_failure() {
  grep -qE "^$1[[:space:]]" dv/known_issues.txt 2>/dev/null
}

run_unit() {
  local name=$1 log="$results/unit-$1.log"
  rm -f "$build/coverage/unit-$name.dat"
  if nice make --no-print-directory unit UNIT="$name" BUILD="$build" > "$log" 2>&1; then
    echo pass > "$results/unit-$name.status"
  else
    echo fail > "$results/unit-$name.status"
  fi
}

run_top() {
  local name=$1 config=$2 case_name=$3
  shift 3
  local log="$results/top-$name.log"
  rm -f "$build/coverage/top-$name.dat"
  if [ -e "$results/top-build-$config.failed" ]; then
    echo "top-level build $config failed" > "$log"
    echo fail > "$results/top-$name.status"
  elif make --no-print-directory top-run TEST="$name" CONFIG="$config" CASE="$case_name" \
      PLUSARGS="$*" BUILD="$build" > "$log" 2>&1; then
    echo pass > "$results/top-$name.status"
  else
    echo fail > "$results/top-$name.status"
  fi
}
export -f run_unit run_top
export build results

# Each top-level build is compiled once, before its tests share it. The unit tests
# run alongside at a lower priority, because the top-level builds take longest.
top_builds=()
top_jobs=$((jobs < 4 ? jobs : 4))
if [ "$scope" = top ] || [ "$scope" = all ]; then
  for config in $(grep -vE '^#|^\s*$' dv/top/tests.txt 2>/dev/null | grep -E "^[^ ]*($filter)" |
      awk '{print $2}' | sort -u); do
    ( make --no-print-directory top-build CONFIG="$config" BUILD="$build" SIM_JOBS="$top_jobs" \
        > "$results/top-build-$config.log" 2>&1 \
        || { echo "top-level build $config failed" >> "$results/build-errors";
             touch "$results/top-build-$config.failed"; } ) &
    top_builds+=($!)
  done
fi

if [ "$scope" = unit ] || [ "$scope" = all ]; then
  # The reference model checks itself against independent calculations
  if echo model_selftest | grep -qE "$filter"; then
    ( if python3 dv/model/selftest.py > "$results/unit-model_selftest.log" 2>&1; then
        echo pass > "$results/unit-model_selftest.status"
      else
        echo fail > "$results/unit-model_selftest.status"
      fi ) &
    selftest=$!
  fi
  ls dv/unit | grep -E "$filter" | xargs -r -P "$jobs" -I{} bash -c 'run_unit {}'
  [ -z "${selftest:-}" ] || wait "$selftest"
fi

if [ "$scope" = top ] || [ "$scope" = all ]; then
  for pid in "${top_builds[@]}"; do
    wait "$pid"
  done
  grep -vE '^#|^\s*$' dv/top/tests.txt 2>/dev/null | grep -E "^[^ ]*($filter)" |
    xargs -r -P "$jobs" -L1 bash -c 'run_top "$@"' _
fi

passed=0
failed=0
expected=0
for status in "$results"/*.status; do
  [ -e "$status" ] || continue
  test_id=$(basename "$status" .status)
  name=${test_id#*-}
  if [ "$(cat "$status")" = pass ]; then
    passed=$((passed + 1))
    echo "PASS  $test_id"
  elif known_failure "$name"; then
    expected=$((expected + 1))
    echo "XFAIL $test_id (listed in dv/known_issues.txt)"
  else
    failed=$((failed + 1))
    echo "FAIL  $test_id (log: $results/$test_id.log)"
  fi
done

if [ -e "$results/build-errors" ]; then
  cat "$results/build-errors"
  failed=$((failed + 1))
fi
if [ $((passed + failed + expected)) -eq 0 ]; then
  echo "no test was run"
  exit 1
fi
echo "$expected expected failures"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
