#!/usr/bin/env bash
# Builds once per unit and per top-level size, then runs every unit testbench
# and every test of dv/tests/top_tests.txt at each seed of SEEDS. Tests in the
# failing-tests table of doc/known_issues.rst do not fail the run while they
# fail, and fail it once they pass. A test listed with the size both runs at
# full size as top-NAME and at the reduced size as top-NAME:reduced.
# TOP_SIZE=full runs every top-level test at full size, and TOP_SIZE=both
# runs every test at full size and the tests listed as reduced or both at
# the reduced size as well.
# TOP_SIZES keeps only the top-level tests of the sizes it names.
# FULLSIZE_LOCK names lock files, separated by colons, of which a full-size
# build holds one on a shared machine. A build is stopped after BUILD_TIMEOUT
# seconds, and a test after TEST_TIMEOUT seconds of CPU time or three times
# that of wall-clock time, and either counts as failed.
set -uo pipefail
build=${1:-build}
parallel=${PARALLEL:-4}
seeds=${SEEDS:-1}
top_size=${TOP_SIZE:-}
top_sizes=${TOP_SIZES:-full reduced}
test_timeout=${TEST_TIMEOUT:-1200}
build_timeout=${BUILD_TIMEOUT:-5400}
build=$(realpath -m "$build")
mkdir -p "$build/logs"
results="$build/test_results.txt"
: >"$results"

# first column of the failing-tests table
known=$(awk '
  /^[-=~^]+$/ { inside = (previous == "Failing tests") }
  inside && match($0, /^ *\* - ``[a-z]+-[A-Za-z0-9_]+``/) {
    name = substr($0, RSTART, RLENGTH)
    sub(/^ *\* - ``/, "", name)
    sub(/``$/, "", name)
    print name
  }
  { previous = $0 }
' doc/known_issues.rst 2>/dev/null | sort -u)

# results: verdict|name|seed|note, seed "-" for builds
record() {
  echo "$1|$2|$3|${4:-}" >>"$results"
}

# one make goal with its log; the verdict goes to the results file
run_goal() {
  local name=$1 seed=$2 log=$3
  shift 3
  local began=$SECONDS lock file
  if [ "$name" = build-top-full ] && [ -n "${FULLSIZE_LOCK:-}" ]; then
    local -a files
    IFS=: read -ra files <<<"$FULLSIZE_LOCK"
    while :; do
      for file in "${files[@]}"; do
        exec {lock}>"$file"
        flock -n "$lock" && break 2
        exec {lock}>&-
      done
      sleep 15
    done
    echo "$name waited $((SECONDS - began)) s for $file" >>"$TIMES"
    began=$SECONDS
  fi
  # A test's limit is CPU time, so that a run slowed by the other jobs on
  # two cores is not taken for a hang.
  local limit=$((3 * test_timeout)) cpu_limit=$test_timeout status cpu TIMEFORMAT="%U %S"
  [ "$seed" = - ] && limit=$build_timeout cpu_limit=unlimited
  cpu=$({ time { (ulimit -t "$cpu_limit" && timeout "$limit" make --no-print-directory "$@") >"$log" 2>&1; }; } 2>&1)
  status=$?
  if [ $status -eq 0 ]; then
    echo "PASS|$name|$seed|" >>"$RESULTS"
  elif [ $status -eq 124 ]; then
    echo "FAIL|$name|$seed|timed out after $limit s, log $log" >>"$RESULTS"
  else
    echo "FAIL|$name|$seed|log $log" >>"$RESULTS"
  fi
  echo "$name $seed took $((SECONDS - began)) s, $(awk '{ printf "%.0f", $1 + $2 }' <<<"$cpu") s of CPU" >>"$TIMES"
}
export -f run_goal
export RESULTS=$results TIMES=$build/logs/times.txt test_timeout build_timeout FULLSIZE_LOCK=${FULLSIZE_LOCK:-}
: >"$TIMES"

built() {
  grep -qx "PASS|$1|-|" "$results"
}

# top-level runs: name and size, full unless given; the runs at full size
# come first because they are the longest
declare -A test_size=()
top_names=()
if [ -s dv/tests/top_tests.txt ]; then
  while read -r name size _; do
    size=${size:-full}
    if [ "$size" != full ] && [ "$size" != reduced ] && [ "$size" != both ]; then
      record FAIL "top-$name" - "size '$size' is neither full, reduced nor both"
      continue
    fi
    case $top_size:$size in
      full:*) runs=("$name|full") ;;
      both:full) runs=("$name|full") ;;
      both:* | *:both) runs=("$name|full" "$name:reduced|reduced") ;;
      *) runs=("$name|$size") ;;
    esac
    for run in "${runs[@]}"; do
      [[ " $top_sizes " == *" ${run#*|} "* ]] || continue
      test_size[${run%|*}]=${run#*|}
      top_names+=("${run%|*}")
    done
  done < <(grep -vE '^\s*(#|$)' dv/tests/top_tests.txt)
  mapfile -t top_names < <(for name in "${top_names[@]}"; do
    echo "${test_size[$name]} $name"
  done | sort -s -k1,1 | awk '{ print $2 }')
fi
if [ "${#top_names[@]}" -eq 0 ] && [ "$top_sizes" = "full reduced" ]; then
  record FAIL top-list - "dv/tests/top_tests.txt is missing or lists no test"
fi

units=()
for dir in dv/unit/*/; do
  [ -f "$dir/tb.f" ] && units+=("$(basename "$dir")")
done

sizes=()
for size in full reduced; do
  for name in "${top_names[@]}"; do
    if [ "${test_size[$name]}" = "$size" ]; then
      sizes+=("$size")
      break
    fi
  done
done

# The top-level binaries build in one slot while the units and the model
# check build in the others and their tests run, and UNITS_DONE, when given,
# is touched then, so that the planted faults can start beside the long
# top-level build.
build_goals() {
  xargs -r -P "$1" -I{} bash -c '
    IFS="|" read -r name log goal <<<"$1"
    run_goal "$name" - "$log" $goal BUILD="$2" JOBS=2
  ' _ {} "$build"
}

test_goals() {
  xargs -r -P "$1" -I{} bash -c '
    IFS="|" read -r name seed goal <<<"$1"
    run_goal "$name" "$seed" "$2/logs/$name-$seed.log" $goal SEED="$seed" BUILD="$2"
  ' _ {} "$build"
}

# each size's tests start once its build is done, beside the next build
top_chain() {
  local size seed name
  for size in "${sizes[@]}"; do
    echo "build-top-$size|$build/logs/build-top-$size.log|top-build SIZE=$size" | build_goals 1
    echo "top builds took $((SECONDS - began)) s up to $size" >>"$TIMES"
    for seed in $seeds; do
      for name in "${top_names[@]}"; do
        [ "${test_size[$name]}" = "$size" ] && built "build-top-$size" &&
          echo "top-$name|$seed|top-${name%:*} SIZE=$size"
      done
    done | test_goals "$parallel" &
  done
  wait
  echo "top tests took $((SECONDS - began)) s from the start" >>"$TIMES"
}

unit_slots=$((parallel > 1 ? parallel - 1 : 1))
began=$SECONDS
top_chain &
top_job=$!

{
  for unit in "${units[@]}"; do
    echo "build-unit-$unit|$build/logs/build-unit-$unit.log|$build/unit/$unit/hbf_tb_unit"
  done
  echo "model-check|$build/logs/model-check.log|-C dv/model check BUILD=$build/model-check"
} | build_goals "$unit_slots"
if ! grep -q "^TEST PASSED" "$build/logs/model-check.log" 2>/dev/null; then
  sed -i 's/^PASS|model-check|-|$/FAIL|model-check|-|no TEST PASSED line/' "$results"
fi
echo "unit builds took $((SECONDS - began)) s" >>"$TIMES"

unit_began=$SECONDS
for seed in $seeds; do
  for unit in "${units[@]}"; do
    built "build-unit-$unit" && echo "unit-$unit|$seed|unit-$unit"
  done
done | test_goals "$unit_slots"
echo "unit tests took $((SECONDS - unit_began)) s" >>"$TIMES"
[ -n "${UNITS_DONE:-}" ] && touch "$UNITS_DONE"

wait "$top_job"

# a test whose build failed has not run, which is a failure
for seed in $seeds; do
  for unit in "${units[@]}"; do
    built "build-unit-$unit" || record FAIL "unit-$unit" "$seed" "not run, build failed"
  done
  for name in "${top_names[@]}"; do
    built "build-top-${test_size[$name]}" || record FAIL "top-$name" "$seed" "not run, build failed"
  done
done

# verdicts; a build counts only when it fails
passed=0
failed=0
declare -A listed_passes=()
declare -A listed_fails=()
while IFS="|" read -r verdict name seed note; do
  where=$name
  [ "$seed" != - ] && where="$name seed $seed"
  if [ "$seed" != - ] && [[ "$note" != "not run"* ]] && grep -qx "${name%:*}" <<<"$known"; then
    if [ "$verdict" = PASS ]; then
      listed_passes[$name]=1
    else
      listed_fails[$name]=1
      echo "KNOWN $where (failing, listed in doc/known_issues.rst)"
    fi
  elif [ "$verdict" = PASS ]; then
    if [ "$seed" != - ] || [ "$name" = model-check ]; then
      echo "PASS $where"
      passed=$((passed + 1))
    fi
  else
    echo "FAIL $where${note:+ ($note)}"
    log=${note##*log }
    [ "$log" != "$note" ] && [ -f "$log" ] && tail -15 "$log" | sed 's/^/    /'
    failed=$((failed + 1))
  fi
done < <(sort -t "|" -k2,2 -k3,3n "$results")

# a listed test that passed at every seed leaves the list
for name in "${!listed_passes[@]}"; do
  if [ -z "${listed_fails[$name]:-}" ]; then
    echo "FAIL $name (passes, but the failing-tests table of doc/known_issues.rst lists it)"
    failed=$((failed + 1))
  fi
done

echo "tests: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
