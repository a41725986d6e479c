rtl/pkg/hbf_pkg.sv
rtl/if/hbf_prod_if.sv
rtl/if/hbf_strm_if.sv
rtl/if/hbf_ctl_if.sv
rtl/lib/hbf_fifo.sv
-f rtl/sum/sum.f
-f rtl/sum/sum_chk.f
dv/unit/sum/hbf_tb_sum.sv
