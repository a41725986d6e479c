interface hbf_prod_if #(
    parameter int unsigned N = hbf_pkg::ENGINES
);

  import hbf_pkg::*;

  // weighted lane samples of one frame, one group per cycle, eight cycles
  logic [N-1:0] valid;
  logic [N-1:0] first;
  logic [N-1:0] last;
  prod_t [N-1:0][LANES-1:0] lane;

  // frame tags, held for the whole frame
  ctx_t [N-1:0] ctx;
  logic [N-1:0][SLOT_W-1:0] slot;
  depth_t [N-1:0] depth;
  logic [N-1:0] line_end;
  logic [N-1:0] tag_only;
  line_flags_t [N-1:0] flags;

  // a result queue entry freed
  logic [N-1:0] credit;

  modport engine(
      output valid,
      output first,
      output last,
      output lane,
      output ctx,
      output slot,
      output depth,
      output line_end,
      output tag_only,
      output flags,
      input credit
  );

  modport sum(
      input valid,
      input first,
      input last,
      input lane,
      input ctx,
      input slot,
      input depth,
      input line_end,
      input tag_only,
      input flags,
      output credit
  );

endinterface
