rtl/lib/hbf_reset_history.sv
-f rtl/ingress/ingress_chk.f
-f rtl/store/store_chk.f
-f rtl/xbar/xbar_chk.f
-f rtl/geom/geom_chk.f
-f rtl/dly/dly_chk.f
-f rtl/engine/engine_chk.f
-f rtl/sum/sum_chk.f
-f rtl/iq/iq_chk.f
-f rtl/out/out_chk.f
-f rtl/ctl/ctl_chk.f
