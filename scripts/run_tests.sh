#!/usr/bin/env bash
# Runs every unit testbench and every listed top-level test. Tests named in
# doc/known_issues.rst are run and reported, but do not fail the run.
set -uo pipefail
build=${1:-build}
parallel=${PARALLEL:-4}
mkdir -p "$build/logs"
results="$build/test_results.txt"
: >"$results"

known=$(grep -oE '``(unit|top)-[A-Za-z0-9_]+``' doc/known_issues.rst 2>/dev/null | tr -d '`' | sort -u)

run_one() {
  local target=$1 build=$2
  if make --no-print-directory "$target" BUILD="$build" JOBS=2 >"$build/logs/$target.log" 2>&1; then
    echo "PASS $target" >>"$build/test_results.txt"
  else
    echo "FAIL $target" >>"$build/test_results.txt"
  fi
}
export -f run_one

if make --no-print-directory -C dv/model check BUILD="$(realpath -m "$build")/model-check" >"$build/logs/model-check.log" 2>&1 &&
  grep -q "^TEST PASSED" "$build/logs/model-check.log"; then
  echo "PASS model-check" >>"$results"
else
  echo "FAIL model-check" >>"$results"
fi

targets=()
for dir in dv/unit/*/; do
  [ -f "$dir/tb.f" ] && targets+=("unit-$(basename "$dir")")
done
printf '%s\n' "${targets[@]}" | xargs -r -P "$parallel" -I{} bash -c 'run_one "$@"' _ {} "$build"

if [ -s dv/tests/top_tests.txt ]; then
  if make --no-print-directory top-build BUILD="$build" >"$build/logs/top-build.log" 2>&1; then
    grep -vE '^\s*(#|$)' dv/tests/top_tests.txt | awk '{print "top-"$1}' |
      xargs -r -P "$parallel" -I{} bash -c 'run_one "$@"' _ {} "$build"
  else
    echo "FAIL top-build" >>"$results"
  fi
fi

passed=0
failed=0
while read -r verdict target; do
  if [ "$verdict" = PASS ]; then
    if grep -qx "$target" <<<"$known"; then
      echo "PASS $target (listed as a known issue, now passing)"
    else
      echo "PASS $target"
    fi
    passed=$((passed + 1))
  elif grep -qx "$target" <<<"$known"; then
    echo "KNOWN $target (failing, listed in doc/known_issues.rst)"
  else
    echo "FAIL $target (log: $build/logs/$target.log)"
    tail -15 "$build/logs/$target.log" | sed 's/^/    /'
    failed=$((failed + 1))
  fi
done < <(sort -k2 "$results")

echo "tests: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
