# the stock repair of the cts step, with a higher buffer limit
repair_timing_helper -max_buffer_percent $::env(HBF_HOLD_BUFFER_PERCENT)

set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed in CTS: $msg"
}

check_placement -verbose
