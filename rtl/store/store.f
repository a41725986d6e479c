rtl/store/hbf_store.sv
