`verilator_config

// the package holds every size and width of the block; each build uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/hbf_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/hbf_geom_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/ctl/hbf_ctl_span_cone_pkg.sv"

// the line parameters take only part of an event entry
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/hbf_geom_pkg.sv" -match "*'cfg'*"

// bus fields that the specification ignores: protection types, the single AXI
// ID per direction, the low byte-address bits and the OKAY/EXOKAY response bit
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/hbf_axil_if.sv" -match "*awaddr*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/hbf_axil_if.sv" -match "*araddr*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/hbf_axil_if.sv" -match "*prot*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/hbf_axi_if.sv" -match "*'bid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/hbf_axi_if.sv" -match "*'rid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/hbf_axi_if.sv" -match "*resp*"

// the widest table entry is 24 bits; the upper table-write bits are reserved
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/hbf_ctl_if.sv" -match "*tbl_data*"

// status and timing signals read only by the bound checkers and the testbench
// monitors, which the synthesis file list does not contain
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/hbf_ring_if.sv" -match "*rsp_valid*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/hbf_evt_if.sv" -match "*core_trigger*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/hbf_evt_if.sv" -match "*admitted*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/hbf_row_if.sv" -match "*first_row*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/hbf_ctl_if.sv" -match "*prep_done*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/hbf_sched_if.sv" -match "*issue_cycle*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/hbf_sched_if.sv" -match "*ring_read*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/hbf_dly_if.sv" -match "*out_valid*"
