+define+HBF_ASAP7_MACROS
dv/lib/asap7/hbf_fakeram7.sv
dv/lib/asap7/hbf_fakeregfile.sv
dv/lib/asap7/fakeram7_128x64.sv
dv/lib/asap7/fakeram7_2048x39.sv
dv/lib/asap7/fakeram7_256x256.sv
dv/lib/asap7/fakeram7_256x32.sv
dv/lib/asap7/fakeram7_256x34.sv
dv/lib/asap7/fakeram7_64x21.sv
dv/lib/asap7/fakeram7_64x25.sv
dv/lib/asap7/fakeram7_64x256.sv
dv/lib/asap7/fakeram7_64x28.sv
dv/lib/asap7/fakeregfile_128x64.sv
dv/lib/asap7/fakeregfile_32x46.sv
dv/lib/asap7/fakeregfile_64x64.sv
rtl/pkg/hbf_pkg.sv
rtl/lib/hbf_ram_1rw.sv
rtl/lib/hbf_ram_1r1w.sv
dv/unit/ram/hbf_tb_ram_port.sv
dv/unit/ram/hbf_tb_ram.sv
dv/unit/ram_macros/hbf_tb_ram_macros.sv
