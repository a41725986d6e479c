rtl/interp/hbf_interp_chk.sv
rtl/interp/hbf_interp_bind.sv
