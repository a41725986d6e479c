--timescale 1ns/1ps
rtl/pkg/hbf_pkg.sv
dv/lib/asap7/fakeram7_64x21.sv
dv/lib/asap7/fakeram7_64x25.sv
dv/lib/asap7/fakeram7_64x28.sv
dv/lib/asap7/fakeram7_128x64.sv
dv/lib/asap7/fakeram7_256x32.sv
dv/lib/asap7/fakeram7_256x34.sv
dv/lib/asap7/fakeram7_2048x39.sv
dv/lib/asap7/fakeram7_64x256.sv
dv/lib/asap7/fakeram7_256x256.sv
dv/lib/asap7/fakeregfile_32x46.sv
dv/lib/asap7/fakeregfile_64x64.sv
dv/lib/asap7/fakeregfile_128x64.sv
dv/tb/hbf_tb_pkg.sv
dv/tb/hbf_tb_seq_pkg.sv
dv/tb/hbf_tb_adc.sv
dv/tb/hbf_tb_afe_port.sv
dv/tb/hbf_tb_axil_master.sv
dv/tb/hbf_tb_axi_chk.sv
dv/tb/hbf_tb_dram.sv
dv/tb/hbf_tb_top.sv
dv/tb/hbf_tb_sw.c
