dv/formal/hbf_sync_skew.sv
rtl/lib/hbf_ram_2clk.sv
rtl/ingress/hbf_afe_fifo.sv
rtl/ingress/hbf_afe_fifo_chk.sv
rtl/ingress/hbf_afe_fifo_bind.sv
dv/unit/afe_fifo/hbf_tb_afe_fifo_env.sv
dv/unit/afe_fifo/hbf_tb_afe_fifo.sv
