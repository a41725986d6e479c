// 72-word banks, so that word addresses wrap at a count that is not a power of two
+define+HBF_GROUPS=4
+define+HBF_ENGINES=2
+define+HBF_BANK_WORDS=72
rtl/pkg/hbf_pkg.sv
rtl/if/hbf_sched_if.sv
rtl/if/hbf_row_if.sv
rtl/if/hbf_ring_if.sv
rtl/lib/hbf_ram_1rw.sv
rtl/lib/hbf_reset_history.sv
rtl/top/hbf_timebase.sv
-f rtl/store/store.f
-f rtl/xbar/xbar.f
-f rtl/store/store_chk.f
-f rtl/xbar/xbar_chk.f
dv/unit/store/hbf_tb_store.sv
dv/unit/xbar/hbf_tb_xbar.sv
