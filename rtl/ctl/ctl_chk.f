rtl/ctl/hbf_ctl_chk.sv
rtl/ctl/hbf_ctl_hold_chk.sv
rtl/ctl/hbf_ctl_figures_chk.sv
rtl/ctl/hbf_ctl_span_chk.sv
rtl/ctl/hbf_ctl_span_cone_chk.sv
rtl/ctl/hbf_ctl_bind.sv
rtl/ctl/hbf_ctl_span_cone_bind.sv
