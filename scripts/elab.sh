#!/usr/bin/env bash
set -euo pipefail
out=${1:-build/elab}
mkdir -p "$out"
export TMPDIR=/tmp

check_build() {
  local name=$1
  shift
  local defines=("$@")
  local slang_args="-Irtl/pkg ${defines[*]} -f rtl/hbf_rtl.f --top hbf_top"
  yosys -q -l "$out/$name.log" -p "
    read_slang $slang_args
    hierarchy -check -top hbf_top
    write_rtlil $out/$name.pre.il
    proc
    opt_clean
    check -assert
    select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
    select -assert-none w:* a:init %i
  " >/dev/null || {
    tail -30 "$out/$name.log"
    echo "elab: $name build failed"
    return 1
  }
  # the slang frontend drives an undriven variable from a buffer of constant x
  if ! python3 scripts/undriven.py "$out/$name.pre.il" >"$out/$name.undriven"; then
    head -20 "$out/$name.undriven"
    echo "elab: $name build has undriven nets"
    return 1
  fi
  echo "elab: $name build clean"
}

check_build reduced -DHBF_GROUPS=2 -DHBF_ENGINES=2 -DHBF_BANK_WORDS=64
check_build full
