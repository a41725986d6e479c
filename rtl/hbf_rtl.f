rtl/pkg/hbf_pkg.sv
rtl/pkg/hbf_geom_pkg.sv
rtl/if/hbf_sched_if.sv
rtl/if/hbf_row_if.sv
rtl/if/hbf_ring_if.sv
rtl/if/hbf_evt_if.sv
rtl/if/hbf_seed_if.sv
rtl/if/hbf_dly_if.sv
rtl/if/hbf_prod_if.sv
rtl/if/hbf_strm_if.sv
rtl/if/hbf_ctl_if.sv
rtl/if/hbf_axil_if.sv
rtl/if/hbf_axi_if.sv
rtl/lib/hbf_sync.sv
rtl/lib/hbf_ram_1rw.sv
rtl/lib/hbf_ram_1r1w.sv
rtl/lib/hbf_ram_2clk.sv
rtl/lib/hbf_fifo.sv
-f rtl/ctl/ctl.f
-f rtl/ingress/ingress.f
-f rtl/store/store.f
-f rtl/xbar/xbar.f
-f rtl/geom/geom.f
-f rtl/dly/dly.f
-f rtl/apod/apod.f
-f rtl/interp/interp.f
-f rtl/engine/engine.f
-f rtl/sum/sum.f
-f rtl/iq/iq.f
-f rtl/out/out.f
rtl/top/hbf_timebase.sv
rtl/top/hbf_top.sv
