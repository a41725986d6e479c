+incdir+dv/tests/cases
rtl/pkg/hbf_pkg.sv
rtl/if/hbf_strm_if.sv
rtl/if/hbf_ctl_if.sv
rtl/lib/hbf_ram_1r1w.sv
rtl/lib/hbf_fifo.sv
-f rtl/iq/iq.f
rtl/sum/hbf_strm_chk.sv
-f rtl/iq/iq_chk.f
dv/unit/iq/hbf_tb_iq.sv
