rtl/out/hbf_out_chk.sv
rtl/out/hbf_out_intake_chk.sv
rtl/out/hbf_out_bind.sv
