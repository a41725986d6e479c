rtl/apod/hbf_apod_chk.sv
rtl/apod/hbf_apod_bind.sv
