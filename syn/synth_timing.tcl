source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Paths from a reset into registers are cut here and timed in the layout,
# because the flow rebuilds the reset trees at placement. Paths from rst_n to
# an output port are timed on the reset net as synthesized, without wire
# delay.
set_false_path -from [get_ports -quiet {rst_n afe_rst_n*}] \
  -to [get_clocks -quiet {core_clk afe_clk_*}]

set corner_args {-corner WC}
source $::env(HBF_SYN_DIR)/timing_report.tcl
