rtl/xbar/hbf_xbar.sv
