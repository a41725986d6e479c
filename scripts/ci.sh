#!/usr/bin/env bash
# lint, elab, tests and mutants, each counted; ends with the pass/fail line
set -uo pipefail
build=${1:-build}
mkdir -p "$build/logs"
passed=0
failed=0

stage() {
  local name=$1
  shift
  echo "== $name"
  if "$@" >"$build/logs/$name.log" 2>&1; then
    echo "PASS $name"
    passed=$((passed + 1))
  else
    tail -30 "$build/logs/$name.log"
    echo "FAIL $name"
    failed=$((failed + 1))
  fi
}

stage lint make --no-print-directory lint BUILD="$build"
stage elab make --no-print-directory elab BUILD="$build"

echo "== test"
bash scripts/run_tests.sh "$build" | tee "$build/logs/test.log"
read -r test_passed test_failed < <(sed -nE 's/^tests: ([0-9]+) passed, ([0-9]+) failed$/\1 \2/p' "$build/logs/test.log")
if [ -z "${test_passed:-}" ]; then
  echo "FAIL test (no result line)"
  failed=$((failed + 1))
else
  passed=$((passed + test_passed))
  failed=$((failed + test_failed))
fi

echo "== mutants"
python3 scripts/mutants.py run "$build/mutants" | tee "$build/logs/mutants.log"
read -r mutant_killed mutant_failed < <(sed -nE 's/^mutants: ([0-9]+) killed, ([0-9]+) failed$/\1 \2/p' "$build/logs/mutants.log")
if [ -z "${mutant_killed:-}" ]; then
  echo "FAIL mutants (no result line)"
  failed=$((failed + 1))
else
  passed=$((passed + mutant_killed))
  failed=$((failed + mutant_failed))
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
