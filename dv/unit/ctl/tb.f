+incdir+dv/unit/ctl
rtl/pkg/hbf_pkg.sv
rtl/pkg/hbf_geom_pkg.sv
rtl/if/hbf_evt_if.sv
rtl/if/hbf_ctl_if.sv
rtl/if/hbf_axil_if.sv
rtl/lib/hbf_ram_1r1w.sv
rtl/lib/hbf_fifo.sv
rtl/lib/hbf_reset_history.sv
rtl/geom/hbf_geom_mul.sv
rtl/geom/hbf_geom_div.sv
rtl/geom/hbf_geom_cordic.sv
rtl/geom/hbf_geom_sqrt.sv
rtl/geom/hbf_geom_focal.sv
rtl/geom/hbf_geom_line.sv
rtl/geom/hbf_geom_probe_table.sv
-f rtl/ctl/ctl.f
-f rtl/ctl/ctl_chk.f
dv/unit/ctl/hbf_span_ref.c
dv/unit/ctl/hbf_tb_ctl_pkg.sv
dv/unit/ctl/hbf_tb_ctl.sv
