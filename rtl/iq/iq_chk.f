rtl/iq/hbf_iq_chk.sv
rtl/iq/hbf_iq_fifo_chk.sv
rtl/iq/hbf_iq_bind.sv
