rtl/sum/hbf_strm_chk.sv
rtl/sum/hbf_sum_engine_chk.sv
rtl/sum/hbf_sum_merge_chk.sv
rtl/sum/hbf_sum_chk.sv
rtl/sum/hbf_sum_bind.sv
