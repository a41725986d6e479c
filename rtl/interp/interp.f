rtl/interp/hbf_interp.sv
