#!/usr/bin/env bash
# Called by make coverage, which passes VERILATOR, VFLAGS and REDUCED_DEFS.
set -uo pipefail
build=$(realpath -m "${1:-build/coverage}")
seed=${SEED:-1}
parallel=${PARALLEL:-2}
test_timeout=${TEST_TIMEOUT:-1200}
build_timeout=${BUILD_TIMEOUT:-5400}
target=90
verilator=${VERILATOR:-verilator}
eval "vflags=(${VFLAGS:-})"
eval "reduced_defs=(${REDUCED_DEFS:-})"
cov_flags=(--coverage-line --coverage-user)
mkdir -p "$build/logs" "$build/data"
results=$build/results.txt
: >"$results"

fail() {
  echo "coverage: $*"
  exit 1
}

# tools
for tool in "$verilator" verilator_coverage awk make; do
  command -v "$tool" >/dev/null || fail "$tool is not installed"
done
[ -s dv/coverage/top_tests.txt ] || fail "dv/coverage/top_tests.txt is missing or empty"
[ -f dv/coverage/exclusions.tsv ] || fail "dv/coverage/exclusions.tsv is missing"

# source files of a file list, nested lists included
list_sources() {
  local token next=
  for token in $(grep -v '^\s*//' "$1"); do
    if [ "$next" = f ]; then
      list_sources "$token"
      next=
    elif [ "$token" = -f ]; then
      next=f
    elif [[ "$token" == *.sv ]]; then
      echo "$token"
    fi
  done
}

# cover modules whose bind target is part of a build
cover_files() {
  local sources bind target
  sources=$(list_sources "$1")
  for bind in dv/coverage/hbf_cov_*_bind.sv; do
    target=$(awk '$1 == "bind" { print $2; exit }' "$bind")
    if grep -qE "^module $target\b" $sources; then
      grep -oE '^bind [a-z0-9_]+ hbf_cov_[a-z0-9_]+' "$bind" | awk '{ print "dv/coverage/" $3 ".sv" }'
      echo "$bind"
    fi
  done | awk '!seen[$0]++'
}

# a binary is rebuilt when a source is newer
stale() {
  local binary=$1
  shift
  [ ! -x "$binary" ] || [ Makefile -nt "$binary" ] || [ -n "$(find "$@" -newer "$binary" -type f \
    \( -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.c' -o -name '*.h' \) -print -quit)" ]
}

build_unit() {
  local unit=$1 dir=$build/unit/$1
  mkdir -p "$dir"
  stale "$dir/hbf_tb_unit" rtl "dv/unit/$unit" dv/tests/cases dv/coverage && {
    rm -f "$dir/hbf_tb_unit"
    timeout "$build_timeout" "$verilator" --binary "${vflags[@]}" "${cov_flags[@]}" -Irtl/pkg \
      -f "dv/unit/$unit/tb.f" $(cover_files "dv/unit/$unit/tb.f") --top-module "hbf_tb_$unit" \
      -Mdir "$dir" -o hbf_tb_unit >"$build/logs/build-unit-$unit.log" 2>&1
  }
  if [ -x "$dir/hbf_tb_unit" ]; then
    echo "PASS|build-unit-$unit" >>"$results"
  else
    echo "FAIL|build-unit-$unit|log $build/logs/build-unit-$unit.log" >>"$results"
  fi
}

build_top() {
  local dir=$build/top
  mkdir -p "$dir"
  stale "$dir/hbf_tb_top" rtl dv/tb dv/model dv/coverage sw && {
    rm -f "$dir/hbf_tb_top"
    {
      make -C dv/model BUILD="$dir/model" &&
        timeout "$build_timeout" "$verilator" --binary "${vflags[@]}" "${cov_flags[@]}" -Irtl/pkg -Idv/tb \
          "${reduced_defs[@]}" -f dv/tb/tb.f $(cover_files dv/tb/tb.f) --top-module hbf_tb_top \
          "$dir/model/libhbf_model.a" -LDFLAGS -lm -Mdir "$dir" -o hbf_tb_top
    } >"$build/logs/build-top.log" 2>&1
  }
  if [ -x "$dir/hbf_tb_top" ]; then
    echo "PASS|build-top" >>"$results"
  else
    echo "FAIL|build-top|log $build/logs/build-top.log" >>"$results"
  fi
}

# one test; its coverage counts only when it passed
run_test() {
  local name=$1 dir=$2 binary=$3
  shift 3
  local log=$build/logs/$name.log data=$build/data/$name.dat began=$SECONDS
  rm -f "$data"
  (cd "$dir" && timeout "$test_timeout" "./$binary" +seed="$seed" "$@" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" +verilator+coverage+file+"$build/data/$name.part" >"$log" 2>&1)
  local status=$?
  if [ "$status" -eq 0 ] && grep -q "^TEST PASSED" "$log" && [ -s "$build/data/$name.part" ]; then
    mv "$build/data/$name.part" "$data"
    echo "PASS|$name|$((SECONDS - began)) s" >>"$results"
  else
    rm -f "$build/data/$name.part"
    [ "$status" -eq 124 ] && status="timed out after $test_timeout s"
    echo "FAIL|$name|status $status, log $log" >>"$results"
  fi
}
export -f run_test
export build seed test_timeout results

units=()
for dir in dv/unit/*/; do
  [ -f "$dir/tb.f" ] && units+=("$(basename "$dir")")
done
top_tests=($(grep -vE '^\s*(#|$)' dv/coverage/top_tests.txt | awk '{ print $1 }'))

# The top level builds and then runs its tests while the units build in the
# other slots and run.
slots=$((parallel > 1 ? parallel - 1 : 1))
began=$SECONDS
export -f build_unit stale cover_files list_sources
export verilator VFLAGS build_timeout
{
  build_top
  if grep -q "^PASS|build-top$" "$results"; then
    for name in "${top_tests[@]}"; do
      echo "top-$name|$build/top|hbf_tb_top|+test=$name"
    done | xargs -r -P "$parallel" -I{} bash -c '
      IFS="|" read -r n d b a <<<"$1"; run_test "$n" "$d" "$b" "$a"' _ {}
  else
    for name in "${top_tests[@]}"; do
      echo "FAIL|top-$name|not run, build failed" >>"$results"
    done
  fi
} &
top_job=$!

printf '%s\n' "${units[@]}" | xargs -r -P "$slots" -I{} bash -c '
  eval "vflags=(${VFLAGS:-})"
  cov_flags=(--coverage-line --coverage-user)
  build_unit "$1"' _ {}
for unit in "${units[@]}"; do
  if grep -q "^PASS|build-unit-$unit$" "$results"; then
    echo "unit-$unit|$build/unit/$unit|hbf_tb_unit"
  else
    echo "FAIL|unit-$unit|not run, build failed" >>"$results"
  fi
done | xargs -r -P "$slots" -I{} bash -c 'IFS="|" read -r n d b <<<"$1"; run_test "$n" "$d" "$b"' _ {}
unit_time=$((SECONDS - began))
wait "$top_job"
run_time=$((SECONDS - began))

# merge, then drop the excluded points and everything outside rtl/
datafiles=("$build"/data/*.dat)
[ -e "${datafiles[0]}" ] || fail "no coverage data was written"
verilator_coverage --write "$build/merged.dat" "${datafiles[@]}" || fail "verilator_coverage could not merge"

: >"$build/excluded.txt"
awk -v q="'" -v excl=dv/coverage/exclusions.tsv -v dropped="$build/excluded.txt" '
  function glob_regex(glob) {
    gsub(/\./, "\\.", glob)
    gsub(/\*/, "[^/]*", glob)
    return "^" glob "$"
  }
  function field(key, name,   parts, n, i, pair) {
    n = split(key, parts, "\001")
    for (i = 1; i <= n; i++) {
      split(parts[i], pair, "\002")
      if (pair[1] == name) return pair[2]
    }
    return ""
  }
  function load(file,   line, i) {
    if (file in loaded) return
    loaded[file] = 1
    while ((getline line < file) > 0) text[file, ++i] = line
    close(file)
  }
  # the point line and every line of its statement ranges, such as 27-30,38
  function any_line(file, key, pattern,   ranges, n, i, ends, first, last, line) {
    load(file)
    if (text[file, field(key, "l")] ~ pattern) return 1
    n = split(field(key, "S"), ranges, ",")
    for (i = 1; i <= n; i++) {
      split(ranges[i], ends, "-")
      first = ends[1] + 0
      last = (ends[2] == "") ? first : ends[2] + 0
      for (line = first; line <= last; line++) {
        if (text[file, line] ~ pattern) return 1
      }
    }
    return 0
  }
  BEGIN {
    while ((getline rule < excl) > 0) {
      if (rule ~ /^[ \t]*(#|$)/) continue
      if (split(rule, part, "\t") != 4 || part[4] !~ /[a-z]/) {
        print "coverage: an exclusion needs four columns and a reason: " rule > "/dev/stderr"
        exit 2
      }
      rules++
      file_re[rules] = glob_regex(part[1])
      kind_re[rules] = part[2]
      text_re[rules] = part[3]
    }
  }
  /^C / {
    key = substr($0, index($0, q) + 1)
    key = substr(key, 1, length(key) - length($NF) - 2)
    file = field(key, "f")
    if (field(key, "page") ~ /^v_user/) { print; next }
    if (file !~ /^rtl\//) next
    for (r = 1; r <= rules; r++) {
      if (file !~ file_re[r]) continue
      if (kind_re[r] != "" && field(key, "o") !~ kind_re[r]) continue
      if (text_re[r] != "" && !any_line(file, key, text_re[r])) continue
      print file ":" field(key, "l") " " field(key, "o") " " $NF >> dropped
      next
    }
    print
    next
  }
  { print }
' "$build/merged.dat" >"$build/design.dat" || fail "the exclusions could not be applied"
verilator_coverage --write-info "$build/design.info" "$build/design.dat" || fail "verilator_coverage could not write the line data"

# runs
echo
echo "Runs"
failed=0
while IFS="|" read -r verdict name note; do
  printf '  %-4s %-26s %s\n' "$verdict" "$name" "$note"
  [ "$verdict" = PASS ] || failed=$((failed + 1))
done < <(sort -t "|" -k2,2 "$results")

# lines and branches per unit folder of rtl/
echo
awk '
  /^SF:/ { file = substr($0, 4); split(file, part, "/"); unit = part[2] }
  file !~ /^rtl\// { next }
  /^DA:/ {
    split(substr($0, 4), v, ",")
    key = file ":" v[1]
    if (!(key in line_hit)) { line_unit[key] = unit; line_hit[key] = 0 }
    if (v[2] > 0) line_hit[key] = 1
  }
  /^BRDA:/ {
    split(substr($0, 6), v, ",")
    key = file ":" v[1] ":" v[2] ":" v[3]
    if (!(key in branch_hit)) { branch_unit[key] = unit; branch_hit[key] = 0 }
    if (v[4] != "-" && v[4] > 0) branch_hit[key] = 1
  }
  END {
    for (k in line_hit) { units[line_unit[k]] = 1; la[line_unit[k]]++; lh[line_unit[k]] += line_hit[k] }
    for (k in branch_hit) { units[branch_unit[k]] = 1; ba[branch_unit[k]]++; bh[branch_unit[k]] += branch_hit[k] }
    for (u in units) print u, lh[u] + 0, la[u] + 0, bh[u] + 0, ba[u] + 0
  }
' "$build/design.info" | sort | awk -v target="$target" '
  function pct(hit, all) { return all ? 100 * hit / all : 100 }
  function row(name, lh, la, bh, ba,   mark) {
    mark = (pct(lh, la) < target || pct(bh, ba) < target) ? "  below " target "%" : ""
    printf "  %-10s %7d %7d %6.1f%% %7d %7d %6.1f%%%s\n", name, lh, la, pct(lh, la), bh, ba, pct(bh, ba), mark
    if (mark != "") low++
  }
  BEGIN { printf "  %-10s %7s %7s %7s %7s %7s %7s\n", "unit", "lines", "of", "", "branch", "of", "" }
  { row($1, $2, $3, $4, $5); tlh += $2; tla += $3; tbh += $4; tba += $5 }
  END {
    if (NR == 0) { print "  no line data"; exit 1 }
    row("total", tlh, tla, tbh, tba)
    exit low
  }
'
low=$?

# cover points, with the tests that hit each
echo
echo "Cover points"
for data in "${datafiles[@]}"; do
  name=$(basename "$data" .dat)
  awk -v test="$name" 'index($0, "\001page\002v_user") { print test " " $0 }' "$data"
done | awk -v q="'" '
  function field(key, name,   parts, n, i, pair) {
    n = split(key, parts, "\001")
    for (i = 1; i <= n; i++) {
      split(parts[i], pair, "\002")
      if (pair[1] == name) return pair[2]
    }
    return ""
  }
  {
    test = $1
    count = $NF
    key = substr($0, index($0, q) + 1)
    key = substr(key, 1, length(key) - length(count) - 2)
    page = field(key, "page")
    sub(/^v_user\//, "", page)
    sub(/__[A-Za-z0-9_]+$/, "", page)
    point = page "." field(key, "o")
    points[point] += count
    if (count > 0 && index(" " tests[point] " ", " " test " ") == 0) tests[point] = tests[point] " " test
  }
  END {
    for (p in points) {
      printf "  %-4s %-46s %s\n", (points[p] > 0 ? "HIT" : "MISS"), p, (points[p] > 0 ? tests[p] : "-")
    }
  }
' | sort -k2 | tee "$build/cover_points.txt"
missed=$(grep -c "^  MISS" "$build/cover_points.txt")
if [ ! -s "$build/cover_points.txt" ]; then
  echo "  no cover point was compiled"
  missed=1
fi

echo
echo "units built and run in $unit_time s, everything in $run_time s"
[ "$failed" -eq 0 ] && [ "$low" -eq 0 ] && [ "$missed" -eq 0 ] && { echo "coverage: passed"; exit 0; }
echo "coverage: failed ($failed runs failed, $low figures below $target%, $missed cover points missed)"
exit 1
