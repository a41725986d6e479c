#!/usr/bin/env bash
# usage: sim.sh BUILD_DIR
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)

failed=0
build_one() {
  local name=$1
  shift
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
    -I"$root/rtl/pkg" "$@" --top-module "hbf_tb_$name" \
    -Mdir "$build/$name" -o "hbf_tb_$name" > "$build/$name-build.log" 2>&1
}

run_one() {
  local name=$1
  local log="$build/$name-run.log"
  (cd "$build/$name" && "./hbf_tb_$name" +seed=1 +verilator+rand+reset+2 +verilator+seed+1) > "$log" 2>&1
  local status=$?
  if [ $status -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
    echo "formal sim $name: PASS ($(grep '^TEST PASSED' "$log" | sed 's/^TEST PASSED: //'))"
  else
    echo "formal sim $name: FAIL"
    tail -5 "$log"
    failed=1
  fi
}

if build_one afe_fifo_prop \
  "$here/hbf_sync_skew.sv" "$root/rtl/lib/hbf_ram_2clk.sv" \
  "$root/rtl/ingress/hbf_afe_fifo.sv" "$root/rtl/ingress/hbf_afe_fifo_chk.sv" \
  "$root/rtl/ingress/hbf_afe_fifo_bind.sv" \
  "$here/hbf_afe_fifo_prop.sv" "$here/hbf_tb_afe_fifo_prop.sv"; then
  run_one afe_fifo_prop
else
  echo "formal sim afe_fifo_prop: build failed"
  tail -20 "$build/afe_fifo_prop-build.log"
  failed=1
fi

if build_one out_guard_prop \
  "$root/rtl/pkg/hbf_pkg.sv" "$root/rtl/out/hbf_out_pkg.sv" "$root/rtl/if/hbf_axi_if.sv" \
  "$root/rtl/out/hbf_out_job_if.sv" "$root/rtl/lib/hbf_ram_1r1w.sv" "$root/rtl/out/hbf_out_guard.sv" "$root/rtl/out/hbf_out_xfer.sv" \
  "$here/hbf_out_guard_prop.sv" "$here/hbf_tb_out_guard_prop.sv"; then
  run_one out_guard_prop
else
  echo "formal sim out_guard_prop: build failed"
  tail -20 "$build/out_guard_prop-build.log"
  failed=1
fi

if build_one sum_credit_prop \
  "$root/rtl/pkg/hbf_pkg.sv" "$root/rtl/sum/hbf_sum_pkg.sv" "$root/rtl/lib/hbf_fifo.sv" "$root/rtl/sum/hbf_sum_engine.sv" \
  "$here/hbf_sum_credit_prop.sv" "$here/hbf_tb_sum_credit_prop.sv"; then
  run_one sum_credit_prop
else
  echo "formal sim sum_credit_prop: build failed"
  tail -20 "$build/sum_credit_prop-build.log"
  failed=1
fi

if build_one ctl_alloc_prop +define+HBF_GROUPS=2 +define+HBF_ENGINES=2 \
  "$root/rtl/pkg/hbf_pkg.sv" "$root/rtl/ctl/hbf_ctl_pkg.sv" "$root/rtl/if/hbf_axil_if.sv" \
  "$root/rtl/ctl/hbf_ctl_regs.sv" "$root/rtl/ctl/hbf_ctl_seq.sv" \
  "$here/hbf_ctl_alloc_prop.sv" "$here/hbf_tb_ctl_alloc_prop.sv"; then
  run_one ctl_alloc_prop
else
  echo "formal sim ctl_alloc_prop: build failed"
  tail -20 "$build/ctl_alloc_prop-build.log"
  failed=1
fi

exit $failed
