+incdir+dv/unit/dly
+incdir+dv/unit/common
rtl/pkg/hbf_pkg.sv
rtl/pkg/hbf_geom_pkg.sv
rtl/if/hbf_ctl_if.sv
rtl/if/hbf_seed_if.sv
rtl/if/hbf_dly_if.sv
rtl/lib/hbf_ram_1r1w.sv
rtl/lib/hbf_reset_history.sv
-f rtl/geom/geom.f
-f rtl/geom/geom_chk.f
-f rtl/dly/dly.f
-f rtl/dly/dly_chk.f
dv/unit/dly/hbf_delay_ref.c
dv/unit/common/hbf_tb_prep_monitor.sv
dv/unit/common/hbf_tb_table_pkg.sv
dv/unit/geom/hbf_tb_geom.sv
