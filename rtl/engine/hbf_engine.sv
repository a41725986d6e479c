module hbf_engine
  import hbf_pkg::*;
  import hbf_geom_pkg::*;
#(
    parameter int unsigned ENGINE_INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    hbf_sched_if.engine sched,
    hbf_ctl_if.engine ctl,
    hbf_seed_if.engine seed,
    hbf_ring_if.requester ring,
    hbf_prod_if.engine prod,
    output ctx_t eng_ctx,
    output logic eng_busy,
    output logic [BLOCK_W-1:0] loaded_block[SLOTS]
);

  // lane schedule, in cycles after the command of a group; the command is
  // issued ISSUE_LAT cycles after its read cycle on the issue side
  localparam int unsigned ISSUE_LAT = 2;
  localparam int unsigned APOD_LAT = 13;
  localparam int unsigned INTERP_LAT = 6;
  localparam int unsigned MASK_AT = (DLY_LAT > APOD_LAT) ? DLY_LAT : APOD_LAT;
  localparam int unsigned WEIGHT_AT = MASK_AT + 1;
  localparam int unsigned REQ_AT = RING_REQ_LAT - ISSUE_LAT;
  localparam int unsigned RSP_AT = REQ_AT + RING_RSP_LAT;
  localparam int unsigned INTERP_AT = RSP_AT + INTERP_LAT;
  localparam int unsigned PRODUCT_AT = INTERP_AT + 1;
  localparam int unsigned EMIT_AT = RSP_AT + ((GROUPS > INTERP_LAT + 1) ? GROUPS : INTERP_LAT + 1);
  localparam int unsigned BOUND_AT = WEIGHT_AT + 2;
  localparam int unsigned RELEASE_DELAY = GROUPS + DLY_LAT + 2;
  localparam int unsigned BOUND_W = DELAY_W + 2;
  localparam int unsigned WINDOW_END = TAPS - WINDOW_PRE;

  typedef logic signed [BOUND_W-1:0] bound_t;

  if (WEIGHT_AT > REQ_AT - 1) begin : g_latency_error
    $error("hbf_engine: the weight is not ready before the ring request");
  end

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    ctx_t ctx;
    logic [SLOT_W-1:0] slot;
    depth_t depth;
    logic line_last;
  } lane_tag_t;

  typedef struct packed {
    logic overrun;
    logic unwritten;
    logic data_end;
  } frame_status_t;

  hbf_dly_if dly_bus ();

  // frame sequencer
  lane_tag_t tag[EMIT_AT+1];
  logic [GROUP_W-1:0] cmd_group;
  logic bound_valid;
  logic bound_any;
  bound_t bound_end;
  logic end_valid;
  logic [SLOT_W-1:0] end_slot;
  logic credit_drop;

  hbf_engine_seq #(
      .ENGINE_INDEX (ENGINE_INDEX),
      .RELEASE_DELAY(RELEASE_DELAY)
  ) u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .sched        (sched),
      .ctl          (ctl),
      .seed_valid   (dly_bus.seed_valid),
      .seed_block   (dly_bus.seed_block),
      .setup_valid  (dly_bus.setup_valid),
      .setup        (dly_bus.setup),
      .release_valid(dly_bus.release_valid),
      .release_buf  (dly_bus.release_buf),
      .committed_row(ring.committed_row),
      .cmd_valid    (tag[0].valid),
      .cmd_first    (tag[0].first),
      .cmd_last     (tag[0].last),
      .cmd_ctx      (tag[0].ctx),
      .cmd_slot     (tag[0].slot),
      .cmd_group    (cmd_group),
      .cmd_depth    (tag[0].depth),
      .cmd_line_last(tag[0].line_last),
      .bound_valid  (bound_valid),
      .bound_any    (bound_any),
      .bound_ctx    (tag[BOUND_AT+1].ctx),
      .bound_slot   (tag[BOUND_AT+1].slot),
      .bound_depth  (tag[BOUND_AT+1].depth),
      .bound_end    (bound_end),
      .end_valid    (end_valid),
      .end_ctx      (tag[EMIT_AT].ctx),
      .end_slot     (end_slot),
      .credit_return(prod.credit[0]),
      .credit_drop  (credit_drop),
      .eng_ctx      (eng_ctx),
      .eng_busy     (eng_busy)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 1; d <= EMIT_AT; d++) begin
        tag[d] <= '0;
      end
    end else begin
      for (int d = 1; d <= EMIT_AT; d++) begin
        tag[d] <= tag[d-1];
      end
    end
  end

  // delay tracker
  assign dly_bus.cmd_valid = tag[0].valid;
  assign dly_bus.cmd_ctx   = tag[0].ctx;
  assign dly_bus.cmd_slot  = tag[0].slot;
  assign dly_bus.cmd_group = cmd_group;
  assign dly_bus.cmd_depth = tag[0].depth;

  hbf_dly #(
      .ENGINE_INDEX(ENGINE_INDEX)
  ) u_dly (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctl         (ctl),
      .seed        (seed),
      .dly         (dly_bus.dly),
      .loaded_block(loaded_block)
  );

  // aperture and window
  logic apod_valid;
  weight_t [LANES-1:0] apod_weight;
  logic [LANES-1:0] apod_inside;

  hbf_apod u_apod (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl           (ctl),
      .in_valid      (tag[0].valid),
      .in_ctx        (tag[0].ctx),
      .in_group      (cmd_group),
      .in_depth      (tag[0].depth),
      .in_center0    (dly_bus.setup[tag[0].ctx[0]][tag[0].slot].ap_center0),
      .in_center_step(dly_bus.setup[tag[0].ctx[0]][tag[0].slot].ap_center_step),
      .in_half_step  (dly_bus.setup[tag[0].ctx[0]][tag[0].slot].ap_half_step),
      .out_valid     (apod_valid),
      .out_weight    (apod_weight),
      .out_inside    (apod_inside)
  );

  // align delay and weight
  localparam int unsigned DELAY_ALIGN = MASK_AT - DLY_LAT;
  localparam int unsigned WEIGHT_ALIGN = MASK_AT - APOD_LAT;
  localparam int unsigned LANE_DELAY_W = LANES * (DELAY_W + FRAC_W + 1);

  logic signed [LANES-1:0][DELAY_W-1:0] mask_index;
  logic [LANES-1:0][FRAC_W-1:0] mask_frac;
  logic [LANES-1:0] mask_dir_ok;
  weight_t [LANES-1:0] mask_weight;
  logic [LANES-1:0] mask_inside;

  hbf_engine_delay #(
      .WIDTH(LANE_DELAY_W),
      .DEPTH(DELAY_ALIGN)
  ) u_delay_align (
      .clk  (clk),
      .rst_n(rst_n),
      .in   ({dly_bus.out_index, dly_bus.out_frac, dly_bus.out_dir_ok}),
      .out  ({mask_index, mask_frac, mask_dir_ok})
  );

  hbf_engine_delay #(
      .WIDTH(LANES * (WEIGHT_W + 1)),
      .DEPTH(WEIGHT_ALIGN)
  ) u_weight_align (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (apod_valid ? {apod_weight, apod_inside} : '0),
      .out  ({mask_weight, mask_inside})
  );

  // directivity cutoff
  typedef struct packed {
    logic   any;
    bound_t value;
  } window_end_t;

  logic signed [LANES-1:0][DELAY_W-1:0] lane_index;
  logic [LANES-1:0][FRAC_W-1:0] lane_frac;
  weight_t [LANES-1:0] lane_weight;
  window_end_t lane_end[LANES];

  always_ff @(posedge clk) begin
    lane_index <= mask_index;
    lane_frac <= mask_frac;
    for (int l = 0; l < LANES; l++) begin
      lane_weight[l] <= mask_dir_ok[l] ? mask_weight[l] : '0;
      // Every lane inside the aperture counts toward readiness. The
      // directivity cutoff can sweep several elements in one depth step, and
      // a zero window entry can hold the only lane of a line.
      lane_end[l].any <= mask_inside[l];
      lane_end[l].value <= bound_t'($signed(mask_index[l])) + bound_t'(WINDOW_END);
    end
  end

  // largest window end of each frame, two tree levels per stage
  function automatic window_end_t later_end(input window_end_t a, input window_end_t b);
    if (!a.any || (b.any && b.value > a.value)) begin
      return b;
    end
    return a;
  endfunction

  window_end_t quarter_end[LANES/4];
  window_end_t cycle_end_q;
  logic cycle_any;
  bound_t cycle_end;
  logic frame_any;
  bound_t frame_end;

  always_ff @(posedge clk) begin
    for (int q = 0; q < LANES / 4; q++) begin
      quarter_end[q] <= later_end(later_end(lane_end[4*q], lane_end[4*q+1]),
                                  later_end(lane_end[4*q+2], lane_end[4*q+3]));
    end
    cycle_end_q <= later_end(
        later_end(quarter_end[0], quarter_end[1]), later_end(quarter_end[2], quarter_end[3])
    );
  end

  assign cycle_any = cycle_end_q.any;
  assign cycle_end = cycle_end_q.value;

  logic   merged_any;
  bound_t merged_end;

  always_comb begin
    merged_any = cycle_any || (frame_any && !tag[BOUND_AT].first);
    merged_end = frame_end;
    if (cycle_any && (tag[BOUND_AT].first || !frame_any || cycle_end > frame_end)) begin
      merged_end = cycle_end;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_any   <= 1'b0;
      frame_end   <= '0;
      bound_valid <= 1'b0;
      bound_any   <= 1'b0;
      bound_end   <= '0;
    end else begin
      if (tag[BOUND_AT].valid) begin
        frame_any <= merged_any;
        frame_end <= merged_end;
      end
      bound_valid <= tag[BOUND_AT].valid && tag[BOUND_AT].last;
      bound_any   <= merged_any;
      bound_end   <= merged_end;
    end
  end

  // align to the request
  logic signed [LANES-1:0][DELAY_W-1:0] request_index;
  logic [LANES-1:0][FRAC_W-1:0] request_frac;
  weight_t [LANES-1:0] request_weight;

  hbf_engine_delay #(
      .WIDTH(LANES * (DELAY_W + FRAC_W + WEIGHT_W)),
      .DEPTH(REQ_AT - 1 - WEIGHT_AT)
  ) u_request_align (
      .clk  (clk),
      .rst_n(rst_n),
      .in   ({lane_index, lane_frac, lane_weight}),
      .out  ({request_index, request_frac, request_weight})
  );

  // ring requests
  row_t request_base;
  logic request_limit_valid;
  row_t request_limit;
  logic [LANES-1:0] request_enable;

  assign request_base = ctl.ctx_run[tag[REQ_AT-1].ctx].base;
  assign request_limit_valid = ctl.ctx_run[tag[REQ_AT-1].ctx].end_valid;
  assign request_limit = ctl.ctx_run[tag[REQ_AT-1].ctx].end_row;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      request_enable[l] = tag[REQ_AT-1].valid && request_weight[l] != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring.req_valid <= '0;
      ring.req_enable <= '0;
      ring.req_limit_valid <= '0;
    end else begin
      ring.req_valid[0] <= tag[REQ_AT-1].valid;
      ring.req_enable[0] <= request_enable;
      ring.req_limit_valid[0] <= tag[REQ_AT-1].valid && request_limit_valid;
    end
  end

  always_ff @(posedge clk) begin
    ring.req_limit[0] <= request_limit;
    for (int l = 0; l < LANES; l++) begin
      ring.req_row[0][l] <= request_base + row_t'($signed(request_index[l])) - row_t'(WINDOW_PRE);
    end
  end

  // carry fraction, enable and weight to the response
  logic [LANES-1:0][FRAC_W-1:0] response_frac;
  logic [LANES-1:0] response_enable;
  logic [LANES-1:0] response_request;
  weight_t [LANES-1:0] response_weight;

  hbf_engine_delay #(
      .WIDTH(LANES * (FRAC_W + 1 + WEIGHT_W)),
      .DEPTH(RSP_AT - REQ_AT + 1)
  ) u_response_align (
      .clk  (clk),
      .rst_n(rst_n),
      .in   ({request_frac, request_enable, request_weight}),
      .out  ({response_frac, response_request, response_weight})
  );

  // the delay line is not reset, so its enables count only with a valid tag
  assign response_enable = tag[RSP_AT].valid ? response_request : '0;

  // ring statuses
  logic [LANES-1:0] lane_ok;
  frame_status_t cycle_status;
  frame_status_t status_q;

  always_comb begin
    cycle_status = '0;
    for (int l = 0; l < LANES; l++) begin
      lane_ok[l] = response_enable[l] && ring.rsp_status[0][l] == RING_OK;
      if (response_enable[l]) begin
        cycle_status.overrun |= (ring.rsp_status[0][l] == RING_OVERWRITTEN);
        cycle_status.unwritten |= (ring.rsp_status[0][l] == RING_UNWRITTEN);
        cycle_status.data_end |= (ring.rsp_status[0][l] == RING_DATA_END);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      status_q <= cycle_status;
    end
  end

  // frame statuses, complete after the last group
  frame_status_t status_acc;
  frame_status_t status_frame;
  frame_status_t emit_status;

  assign status_frame = (tag[RSP_AT+1].first ? '0 : status_acc) | status_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_acc <= '0;
    end else if (tag[RSP_AT+1].valid) begin
      status_acc <= status_frame;
    end
  end

  hbf_engine_delay #(
      .WIDTH($bits(frame_status_t)),
      .DEPTH(EMIT_AT - RSP_AT - GROUPS),
      .RESET(1'b1)
  ) u_status_align (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (status_frame),
      .out  (emit_status)
  );

  // interpolation and weighting
  logic [INTERP_SET_W-1:0] command_set;
  logic [INTERP_SET_W-1:0] response_set;
  logic interp_valid;
  interp_t [LANES-1:0] interp_sample;
  logic [LANES-1:0] product_ok;
  weight_t [LANES-1:0] product_weight;
  prod_t [LANES-1:0] product;
  prod_t [LANES-1:0] emit_product;

  // the table set travels with the line-sample from its own context
  assign command_set = ctl.ctx_cfg[tag[0].ctx].interp_set;

  hbf_engine_delay #(
      .WIDTH(INTERP_SET_W),
      .DEPTH(RSP_AT)
  ) u_set_align (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (command_set),
      .out  (response_set)
  );

  hbf_interp u_interp (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctl       (ctl),
      .in_valid  (tag[RSP_AT].valid),
      .in_set    (response_set),
      .in_frac   (response_frac),
      .in_data   (ring.rsp_data[0]),
      .out_valid (interp_valid),
      .out_sample(interp_sample)
  );

  hbf_engine_delay #(
      .WIDTH(LANES * (1 + WEIGHT_W)),
      .DEPTH(INTERP_LAT)
  ) u_product_align (
      .clk  (clk),
      .rst_n(rst_n),
      .in   ({lane_ok, response_weight}),
      .out  ({product_ok, product_weight})
  );

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      product[l] <= (interp_valid && product_ok[l]) ?
          prod_t'($signed(interp_sample[l]) * $signed({1'b0, product_weight[l]})) : '0;
    end
  end

  hbf_engine_delay #(
      .WIDTH(LANES * PROD_W),
      .DEPTH(EMIT_AT - PRODUCT_AT)
  ) u_emit_align (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (product),
      .out  (emit_product)
  );

  // data end and dropped frames
  logic kill_valid[SLOTS];
  ctx_t kill_ctx[SLOTS];
  lane_tag_t emit_tag;
  logic emit_dropped;
  logic emit_data_end;
  frame_status_t emit_flags;
  logic held_dropped;
  logic held_data_end;
  frame_status_t held_flags;

  assign emit_tag = tag[EMIT_AT];
  assign emit_dropped = emit_tag.first ? (kill_valid[emit_tag.slot] && kill_ctx[emit_tag.slot] == emit_tag.ctx)
      : held_dropped;
  assign emit_data_end = emit_tag.first ? (!emit_dropped && emit_status.data_end) : held_data_end;
  assign emit_flags = emit_tag.first ? emit_status : held_flags;
  assign end_valid = emit_tag.valid && emit_tag.first && emit_data_end;
  assign end_slot = emit_tag.slot;
  assign credit_drop = emit_tag.valid && emit_tag.first && emit_dropped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_dropped <= 1'b0;
      held_data_end <= 1'b0;
      held_flags <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        kill_valid[s] <= 1'b0;
        kill_ctx[s]   <= '0;
      end
    end else begin
      if (emit_tag.valid && emit_tag.first) begin
        held_dropped <= emit_dropped;
        held_data_end <= emit_data_end;
        held_flags <= emit_flags;
      end

      // a line's first command retires an old kill of the same context
      if (tag[0].valid && tag[0].first && tag[0].depth == '0
          && kill_ctx[tag[0].slot] == tag[0].ctx) begin
        kill_valid[tag[0].slot] <= 1'b0;
      end

      if (end_valid) begin
        kill_valid[emit_tag.slot] <= 1'b1;
        kill_ctx[emit_tag.slot]   <= emit_tag.ctx;
      end
    end
  end

  // product frames
  logic emit_live;

  assign emit_live = emit_tag.valid && !emit_dropped;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prod.valid <= '0;
      prod.first <= '0;
      prod.last <= '0;
      prod.line_end <= '0;
      prod.tag_only <= '0;
      prod.flags <= '0;
    end else begin
      prod.valid[0] <= emit_live;
      prod.first[0] <= emit_live && emit_tag.first;
      prod.last[0] <= emit_live && emit_tag.last;
      prod.line_end[0] <= emit_live && (emit_tag.line_last || emit_data_end);
      prod.tag_only[0] <= emit_live && emit_data_end;
      prod.flags[0] <= emit_live ?
      '{
          read_error: 1'b0,
          unwritten: emit_flags.unwritten,
          overrun: emit_flags.overrun,
          ended_early: emit_data_end,
          invalid: emit_data_end
      }
      : '0;
    end
  end

  always_ff @(posedge clk) begin
    prod.ctx[0]   <= emit_tag.ctx;
    prod.slot[0]  <= emit_tag.slot;
    prod.depth[0] <= emit_tag.depth;
    for (int l = 0; l < LANES; l++) begin
      prod.lane[0][l] <= emit_data_end ? '0 : emit_product[l];
    end
  end

endmodule
