rtl/interp/hbf_interp_lane.sv
rtl/interp/hbf_interp.sv
