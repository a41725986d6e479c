rtl/out/hbf_out_pkg.sv
rtl/out/hbf_out_job_if.sv
rtl/out/hbf_out_intake.sv
rtl/out/hbf_out_guard.sv
rtl/out/hbf_out_xfer.sv
rtl/out/hbf_out.sv
