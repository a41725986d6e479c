rtl/ingress/hbf_afe_fifo_chk.sv
rtl/ingress/hbf_afe_fifo_bind.sv
rtl/ingress/hbf_ingress_chk.sv
rtl/ingress/hbf_ingress_bind.sv
