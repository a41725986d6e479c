+incdir+dv/unit/dly
rtl/pkg/hbf_pkg.sv
rtl/pkg/hbf_geom_pkg.sv
rtl/if/hbf_ctl_if.sv
rtl/if/hbf_seed_if.sv
rtl/if/hbf_dly_if.sv
rtl/lib/hbf_ram_1r1w.sv
rtl/lib/hbf_reset_history.sv
-f rtl/dly/dly.f
-f rtl/dly/dly_chk.f
dv/unit/dly/hbf_delay_ref.c
dv/unit/dly/hbf_tb_dly.sv
