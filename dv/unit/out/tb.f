rtl/pkg/hbf_pkg.sv
rtl/if/hbf_strm_if.sv
rtl/if/hbf_ctl_if.sv
rtl/if/hbf_axi_if.sv
rtl/lib/hbf_ram_1r1w.sv
rtl/lib/hbf_fifo.sv
-f rtl/out/out.f
-f rtl/out/out_chk.f
dv/unit/out/hbf_tb_out_mem.sv
dv/unit/out/hbf_tb_out.sv
