rtl/store/hbf_store_chk.sv
rtl/store/hbf_store_bind.sv
