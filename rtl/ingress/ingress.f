rtl/ingress/hbf_ingress_pkg.sv
rtl/ingress/hbf_afe_fifo.sv
rtl/ingress/hbf_afe_port.sv
rtl/ingress/hbf_ingress_align.sv
rtl/ingress/hbf_ingress_batch.sv
rtl/ingress/hbf_ingress.sv
