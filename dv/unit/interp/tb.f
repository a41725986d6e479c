rtl/pkg/hbf_pkg.sv
rtl/pkg/hbf_geom_pkg.sv
rtl/if/hbf_ctl_if.sv
-f rtl/interp/interp.f
-f rtl/interp/interp_chk.f
dv/unit/common/hbf_tb_table_pkg.sv
dv/unit/interp/hbf_tb_interp.sv
