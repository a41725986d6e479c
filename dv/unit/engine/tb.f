+incdir+dv/unit/dly
rtl/pkg/hbf_pkg.sv
rtl/pkg/hbf_geom_pkg.sv
rtl/if/hbf_sched_if.sv
rtl/if/hbf_ctl_if.sv
rtl/if/hbf_seed_if.sv
rtl/if/hbf_dly_if.sv
rtl/if/hbf_ring_if.sv
rtl/if/hbf_prod_if.sv
rtl/lib/hbf_ram_1rw.sv
rtl/lib/hbf_reset_history.sv
rtl/top/hbf_timebase.sv
dv/unit/engine/hbf_lane_ref_pkg.sv
dv/unit/engine/hbf_dly.sv
-f rtl/apod/apod.f
-f rtl/interp/interp.f
-f rtl/engine/engine.f
-f rtl/engine/engine_chk.f
dv/unit/dly/hbf_delay_ref.c
dv/unit/common/hbf_tb_table_pkg.sv
dv/unit/engine/hbf_tb_engine.sv
