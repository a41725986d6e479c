rtl/ctl/hbf_ctl_pkg.sv
rtl/ctl/hbf_ctl_span_cone_pkg.sv
rtl/ctl/hbf_ctl_span_pkg.sv
rtl/ctl/hbf_ctl_regs.sv
rtl/ctl/hbf_ctl_span_tables.sv
rtl/ctl/hbf_ctl_span_cone_eval.sv
rtl/ctl/hbf_ctl_span_cone.sv
rtl/ctl/hbf_ctl_span_depths.sv
rtl/ctl/hbf_ctl_span_setup.sv
rtl/ctl/hbf_ctl_span_station.sv
rtl/ctl/hbf_ctl_span_sets.sv
rtl/ctl/hbf_ctl_span_ends.sv
rtl/ctl/hbf_ctl_span_bound.sv
rtl/ctl/hbf_ctl_span_interval.sv
rtl/ctl/hbf_ctl_span_walk.sv
rtl/ctl/hbf_ctl_span_event.sv
rtl/ctl/hbf_ctl_span.sv
rtl/ctl/hbf_ctl_figures.sv
rtl/ctl/hbf_ctl_check.sv
rtl/ctl/hbf_ctl_seq.sv
rtl/ctl/hbf_ctl.sv
