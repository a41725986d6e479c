rtl/sum/hbf_sum_pkg.sv
rtl/sum/hbf_sum_engine.sv
rtl/sum/hbf_sum_merge.sv
rtl/sum/hbf_sum.sv
