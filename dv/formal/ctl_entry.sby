[options]
timeout 1200
mode prove
depth 4
vcd_sim on

[engines]
smtbmc yices
abc pdr

[script]
read_slang -DFORMAL -DHBF_CTL_INDUCTION -DHBF_CTL_ENTRY -DHBF_GROUPS=2 -DHBF_ENGINES=2 hbf_pkg.sv hbf_ctl_pkg.sv hbf_axil_if.sv hbf_ctl_regs.sv hbf_ctl_seq.sv hbf_ctl_alloc_prop.sv --top hbf_ctl_alloc_prop
prep -top hbf_ctl_alloc_prop

[files]
../../rtl/pkg/hbf_defines.svh
../../rtl/pkg/hbf_pkg.sv
../../rtl/ctl/hbf_ctl_pkg.sv
../../rtl/if/hbf_axil_if.sv
../../rtl/ctl/hbf_ctl_regs.sv
../../rtl/ctl/hbf_ctl_seq.sv
hbf_ctl_alloc_prop.sv
