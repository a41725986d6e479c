# Black-box the units only after slang has elaborated the whole design,
# because slang refuses a black box with interface ports. Slang names the
# module of every instance NAME$PATH.
set units {hbf_ctl hbf_timebase hbf_ingress hbf_store hbf_xbar hbf_geom hbf_sum hbf_iq hbf_out
  hbf_engine_seq hbf_dly hbf_apod hbf_interp}

set boxes {}
foreach unit $units {
  foreach module [tee -q -s result.string select -list-mod ${unit}\$*] {
    blackbox $module
    lappend boxes $module
  }
}

# their ports, for the timing models of the top
select {*}[lmap box $boxes {string cat = $box}]
write_verilog -blackboxes -selected -noattr $::env(RESULTS_DIR)/1_1_blackboxes.v
select -clear
