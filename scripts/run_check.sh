#!/usr/bin/env bash
# Runs every target of make check in three streams and fails if any of them fails.
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
cores=$(nproc)
mkdir -p "$build"

# The tests and their coverage hold the longest chain (the two top-level builds, then
# the top-level runs), so the mutants run beside them at a lower priority. The proofs
# keep the tests' priority and start first, because their wall-clock limits must hold
# on two cores, where a lower priority starves the solver. They get half the jobs to
# keep the peak memory down.
nice -n 10 make BUILD="$build" mutants > "$build/check_mutants.log" 2>&1 &
mutants=$!
make -k BUILD="$build" formal lint elab formal-sim FORMAL_JOBS=$(((cores + 1) / 2)) \
  > "$build/check_other.log" 2>&1 &
checks=$!

status=0
make -k BUILD="$build" test coverage || status=1
wait "$checks" || status=1
wait "$mutants" || status=1

echo "---- lint, elab, formal, formal-sim ----"
cat "$build/check_other.log"
echo "---- mutants ----"
cat "$build/check_mutants.log"
if [ "$status" -eq 0 ]; then
  echo "check: every target passed"
else
  echo "check: a target failed"
fi
exit "$status"
