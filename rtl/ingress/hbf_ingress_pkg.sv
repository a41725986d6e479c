package hbf_ingress_pkg;

  import hbf_pkg::*;

  localparam int unsigned AFE_FIFO_DEPTH = 16;
  localparam int unsigned STALE_ROWS = 8;
  localparam int unsigned FALLBACK_CYCLES = 1024;
  localparam int unsigned TRIGGER_STAGES = 2;

  localparam int unsigned STALE_W = $clog2(STALE_ROWS + 1);
  localparam int unsigned FALLBACK_W = $clog2(FALLBACK_CYCLES + 1);

  // one frame edge of one port as it crosses the FIFO
  typedef struct packed {
    logic gap;
    logic mark;
    sample_t [LANES-1:0] data;
  } afe_entry_t;

  localparam int unsigned AFE_ENTRY_W = $bits(afe_entry_t);

endpackage
