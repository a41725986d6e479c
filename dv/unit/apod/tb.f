rtl/pkg/hbf_pkg.sv
rtl/pkg/hbf_geom_pkg.sv
rtl/if/hbf_ctl_if.sv
rtl/lib/hbf_ram_1rw.sv
-f rtl/apod/apod.f
-f rtl/apod/apod_chk.f
dv/unit/common/hbf_tb_table_pkg.sv
dv/unit/apod/hbf_tb_apod.sv
