-f rtl/apod/apod_chk.f
-f rtl/interp/interp_chk.f
rtl/engine/hbf_engine_chk.sv
rtl/engine/hbf_engine_bind.sv
