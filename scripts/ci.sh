#!/usr/bin/env bash
# lint, elab, formal, tests, coverage and planted faults, each counted; ends
# with the pass/fail line
set -uo pipefail
build=$(realpath -m "${1:-build}")
mkdir -p "$build/logs"
export CCACHE_DIR=${CCACHE_DIR:-$build/ccache}
start=$SECONDS

# Lint and elab run beside the test builds, and the planted faults beside the
# top-level build and tests, all at a lower priority, so that on two cores the
# full-size build and its tests, the longest chain, go first.
stage() {
  local name=$1 began=$SECONDS status cpu TIMEFORMAT="%U %S"
  shift
  cpu=$({ time { "$@" >"$build/logs/$name.log" 2>&1; }; } 2>&1)
  status=$?
  if [ $status -eq 0 ]; then
    echo "PASS" >"$build/logs/$name.verdict"
  else
    echo "FAIL" >"$build/logs/$name.verdict"
  fi
  echo "$name took $((SECONDS - began)) s, $(cpu_seconds "$cpu") s of CPU" >"$build/logs/$name.time"
}

# user and system seconds of bash's time
cpu_seconds() {
  awk '{ printf "%.0f", $1 + $2 }' <<<"$1"
}

rm -f "$build"/logs/*.verdict
stage lint nice -n 5 make --no-print-directory lint BUILD="$build" &
lint_job=$!
stage elab nice -n 5 make --no-print-directory elab BUILD="$build" &
elab_job=$!
# Formal keeps the normal priority, because the time limit of each proof is
# wall-clock time. Niced on two cores, ctl_own ran past its 20 minutes.
stage formal make --no-print-directory formal BUILD="$build" &
formal_job=$!

# the planted faults start once the unit tests have run, beside the
# top-level build and tests, and reuse the units' objects through ccache
export UNITS_DONE=$build/logs/units.done
rm -f "$UNITS_DONE"
stage test bash scripts/run_tests.sh "$build" &
test_job=$!
while [ ! -e "$UNITS_DONE" ] && kill -0 "$test_job" 2>/dev/null; do
  sleep 5
done
stage mutants nice -n 5 python3 scripts/mutants.py run "$build/mutants"
echo "== mutants"
cat "$build/logs/mutants.log"
wait "$test_job"
echo "== test"
cat "$build/logs/test.log"

# coverage merges the data that the unit and reduced-size runs left
stage coverage python3 scripts/coverage.py "$build"
echo "== coverage"
cat "$build/logs/coverage.log"
wait "$lint_job" "$elab_job" "$formal_job"

passed=0
failed=0
for name in lint elab formal coverage; do
  if [ "$(cat "$build/logs/$name.verdict" 2>/dev/null)" = PASS ]; then
    echo "PASS $name"
    passed=$((passed + 1))
  else
    echo "FAIL $name (log: $build/logs/$name.log)"
    tail -30 "$build/logs/$name.log" | sed 's/^/    /'
    failed=$((failed + 1))
  fi
done

# each runner ends with its own count line
count() {
  local pattern=$1 log=$2 name=$3
  local line
  line=$(sed -nE "s/$pattern/\1 \2/p" "$log" | tail -1)
  if [ -z "$line" ]; then
    echo "FAIL $name (no result line)"
    failed=$((failed + 1))
    return
  fi
  read -r good bad <<<"$line"
  passed=$((passed + good))
  failed=$((failed + bad))
}
count '^tests: ([0-9]+) passed, ([0-9]+) failed$' "$build/logs/test.log" test
count '^mutants: ([0-9]+) killed, ([0-9]+) failed$' "$build/logs/mutants.log" mutants

echo "longest jobs:"
grep -E "^(build-|unit-|top-|model-check)" "$build/logs/times.txt" 2>/dev/null | grep -v waited | sort -k4,4nr | head -8 | sed 's/^/    /'
echo "stages:"
{
  cat "$build"/logs/{lint,elab,formal,test,mutants,coverage}.time 2>/dev/null
  grep waited "$build/logs/times.txt" 2>/dev/null
  grep -E "^(unit|top|builds) [a-z ]*took" "$build/logs/times.txt" 2>/dev/null
} | sed 's/^/    /'
echo "ci took $((SECONDS - start)) s"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
