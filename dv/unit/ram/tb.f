rtl/pkg/hbf_pkg.sv
rtl/lib/hbf_ram_1rw.sv
rtl/lib/hbf_ram_1r1w.sv
dv/unit/ram/hbf_tb_ram_port.sv
dv/unit/ram/hbf_tb_ram.sv
