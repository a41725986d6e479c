rtl/pkg/hbf_pkg.sv
rtl/pkg/hbf_geom_pkg.sv
rtl/lib/hbf_ram_1r1w.sv
rtl/geom/hbf_geom_mul.sv
rtl/geom/hbf_geom_sqrt.sv
rtl/geom/hbf_geom_probe_table.sv
rtl/ctl/hbf_ctl_span_cone_pkg.sv
rtl/ctl/hbf_ctl_span_tables.sv
rtl/ctl/hbf_ctl_span_cone_eval.sv
rtl/ctl/hbf_ctl_span_cone.sv
dv/unit/ctl_cone/hbf_cone_ref.c
dv/unit/ctl_cone/hbf_tb_ctl_cone.sv
rtl/ctl/hbf_ctl_span_cone_chk.sv
