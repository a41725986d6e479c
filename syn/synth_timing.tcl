source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# resets stay unbuffered until placement, so only data pins are timed here
set_false_path -from [get_ports {rst_n afe_rst_n*}]

set corner_args {-corner WC}
source $::env(HBF_SYN_DIR)/timing_report.tcl
