rtl/ctl/hbf_ctl_pkg.sv
rtl/ctl/hbf_ctl_span_pkg.sv
rtl/ctl/hbf_ctl_span_cone_pkg.sv
rtl/ctl/hbf_ctl_regs.sv
rtl/ctl/hbf_ctl_span_tables.sv
rtl/ctl/hbf_ctl_span_limits.sv
rtl/ctl/hbf_ctl_span_rows.sv
rtl/ctl/hbf_ctl_span_cone_eval.sv
rtl/ctl/hbf_ctl_span_cone.sv
rtl/ctl/hbf_ctl_span_point.sv
rtl/ctl/hbf_ctl_span.sv
rtl/ctl/hbf_ctl_check.sv
rtl/ctl/hbf_ctl_seq.sv
rtl/ctl/hbf_ctl.sv
