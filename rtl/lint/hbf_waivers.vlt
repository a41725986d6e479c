`verilator_config

// the package holds every size and width of the block; each build uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/hbf_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/hbf_geom_pkg.sv"
