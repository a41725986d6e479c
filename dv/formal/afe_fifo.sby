[options]
timeout 1200
mode bmc
depth 46
multiclock on

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL hbf_sync_skew.sv hbf_ram_2clk.sv hbf_afe_fifo.sv hbf_afe_fifo_prop.sv --top hbf_afe_fifo_prop
setundef -undriven -anyseq
prep -top hbf_afe_fifo_prop

[files]
hbf_sync_skew.sv
../../rtl/lib/hbf_ram_2clk.sv
../../rtl/ingress/hbf_afe_fifo.sv
hbf_afe_fifo_prop.sv
