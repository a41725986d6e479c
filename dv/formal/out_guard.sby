[options]
timeout 1200
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL hbf_pkg.sv hbf_out_pkg.sv hbf_axi_if.sv hbf_out_job_if.sv hbf_ram_1r1w.sv hbf_out_guard.sv hbf_out_xfer.sv hbf_out_guard_prop.sv --top hbf_out_guard_prop
prep -top hbf_out_guard_prop

[files]
../../rtl/pkg/hbf_defines.svh
../../rtl/pkg/hbf_pkg.sv
../../rtl/out/hbf_out_pkg.sv
../../rtl/if/hbf_axi_if.sv
../../rtl/out/hbf_out_job_if.sv
../../rtl/lib/hbf_ram_1r1w.sv
../../rtl/out/hbf_out_guard.sv
../../rtl/out/hbf_out_xfer.sv
hbf_out_guard_prop.sv
