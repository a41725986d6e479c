rtl/pkg/hbf_pkg.sv
rtl/if/hbf_ctl_if.sv
rtl/if/hbf_evt_if.sv
rtl/if/hbf_row_if.sv
rtl/lib/hbf_sync.sv
rtl/lib/hbf_ram_2clk.sv
rtl/lib/hbf_reset_history.sv
-f rtl/ingress/ingress.f
-f rtl/ingress/ingress_chk.f
dv/unit/ingress/hbf_tb_ingress.sv
