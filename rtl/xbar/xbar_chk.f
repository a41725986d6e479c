rtl/xbar/hbf_xbar_chk.sv
rtl/xbar/hbf_xbar_bind.sv
