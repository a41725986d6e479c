# maximum port delays by the register boundary of the signal, for a period of
# clk_period; the block's own port delays come from clocks.sdc
set register_share 600
set logic_share 1500

# Ports whose signal has logic on the driving side, from the register boundary
# table of the block design. Each row gives the port, the side of this unit
# and the side of its neighbour. Every other input comes from a register, and
# every other output leaves a register for a neighbour that may have logic.
set boundary {
  hbf_timebase {
    sched.issue_frame_start logic register
    sched.issue_read logic register
    sched.ring_read logic register
    sched.ring_write logic register
  }
  hbf_ctl {
    ctl.loss_cycles logic logic
    ctl.prep_valid logic logic
    evt.core_trigger register logic
  }
  hbf_ingress {
    ctl.loss_cycles logic logic
    evt.core_trigger logic register
  }
  hbf_store {
    sched.ring_read register logic
    sched.ring_write register logic
    ring.rsp_data logic logic
    ring.rsp_status logic logic
  }
  hbf_xbar {
    sched.ring_read register logic
    sched.ring_write register logic
    group.rsp_data logic logic
    group.rsp_status logic logic
    engine.committed_row logic logic
  }
  hbf_geom {
    ctl.prep_valid logic logic
  }
  hbf_engine {
    sched.issue_frame_start register logic
    sched.issue_read register logic
    ring.committed_row logic logic
  }
  hbf_engine_seq {
    sched.issue_frame_start register logic
    sched.issue_read register logic
    committed_row logic logic
    seed_valid logic logic
    seed_block logic logic
    setup_valid logic logic
    setup logic logic
    end_valid logic logic
    credit_drop logic logic
  }
  hbf_dly {
    dly.seed_valid logic logic
    dly.seed_block logic logic
    dly.setup_valid logic logic
    dly.setup logic logic
  }
  hbf_apod {
    in_center0 register logic
    in_center_step register logic
    in_half_step register logic
  }
  hbf_iq {
    iq.valid logic logic
    iq.data logic register
    iq.ready logic logic
  }
  hbf_out {
    strm.valid logic logic
    strm.data register logic
    strm.ready logic logic
  }
}

# a side that registers the signal needs one share, and the other side takes
# the rest of the period; logic on both sides splits it evenly
proc external_delay {own other} {
  if {$other == "register"} {
    return $::register_share
  }
  if {$own == "register"} {
    return [expr {$::clk_period - $::register_share}]
  }
  return $::logic_share
}

# ports wired straight to a port of the block
proc block_port {port} {
  return [expr {[string match axil.* $port] || [string match axi.* $port] ||
    $port == "irq" || $port == "rst_n"}]
}

# the block's own ports take the block's delays
proc boundary_delay {unit port direction} {
  if {[block_port $port]} {
    return [expr {$direction == "input" ? $::core_input_max : $::core_output_max}]
  }
  set own register
  set other [expr {$direction == "input" ? "register" : "logic"}]
  if {[dict exists $::boundary $unit]} {
    foreach {name row_own row_other} [dict get $::boundary $unit] {
      if {$port == $name || [string match "$name\\\[*" $port]} {
        set own $row_own
        set other $row_other
      }
    }
  }
  return [external_delay $own $other]
}
