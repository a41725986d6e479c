rtl/apod/hbf_apod.sv
