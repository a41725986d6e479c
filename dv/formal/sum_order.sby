[options]
timeout 1200
mode bmc
depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DHBF_SUM_ORDER hbf_pkg.sv hbf_sum_pkg.sv hbf_fifo.sv hbf_sum_engine.sv hbf_sum_credit_prop.sv --top hbf_sum_credit_prop
prep -top hbf_sum_credit_prop

[files]
../../rtl/pkg/hbf_defines.svh
../../rtl/pkg/hbf_pkg.sv
../../rtl/sum/hbf_sum_pkg.sv
../../rtl/lib/hbf_fifo.sv
../../rtl/sum/hbf_sum_engine.sv
hbf_sum_credit_prop.sv
