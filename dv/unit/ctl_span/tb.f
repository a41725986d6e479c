rtl/pkg/hbf_pkg.sv
rtl/pkg/hbf_geom_pkg.sv
rtl/geom/hbf_geom_div.sv
rtl/geom/hbf_geom_mul.sv
rtl/geom/hbf_geom_sqrt.sv
rtl/lib/hbf_fifo.sv
rtl/ctl/hbf_ctl_span_cone_pkg.sv
rtl/ctl/hbf_ctl_span_pkg.sv
rtl/ctl/hbf_ctl_span_depths.sv
rtl/ctl/hbf_ctl_span_station.sv
rtl/ctl/hbf_ctl_span_sets.sv
rtl/ctl/hbf_ctl_span_ends.sv
rtl/ctl/hbf_ctl_span_bound.sv
rtl/ctl/hbf_ctl_span_setup.sv
dv/unit/ctl_span/hbf_tb_ctl_span.c
dv/unit/ctl_span/hbf_tb_ctl_span.sv
