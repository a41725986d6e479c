package hbf_sum_pkg;

  import hbf_pkg::*;

  // one result queue entry: a line-sample or a line end
  typedef struct packed {
    rf_t rf;
    ctx_t ctx;
    logic [SLOT_W-1:0] slot;
    depth_t depth;
    logic line_end;
    logic tag_only;
    line_flags_t flags;
  } sum_entry_t;

  localparam int unsigned ENGINE_SHIFT = $clog2(ENGINES);

endpackage
