module hbf_sum_engine
  import hbf_pkg::*;
  import hbf_sum_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic in_first,
    input logic in_last,
    input prod_t [LANES-1:0] in_lane,
    input ctx_t in_ctx,
    input logic [SLOT_W-1:0] in_slot,
    input depth_t in_depth,
    input logic in_line_end,
    input logic in_tag_only,
    input line_flags_t in_flags,

    input logic [CONTEXTS-1:0][SHIFT_W-1:0] rf_shift,

    input logic pop,
    output logic head_valid,
    output sum_entry_t head
);

  localparam int unsigned QUADS = LANES / 4;
  localparam int unsigned QUAD_W = PROD_W + 2;
  localparam int unsigned TREE_W = QUAD_W + $clog2(QUADS);
  localparam int unsigned QUEUE_W = $clog2(SUM_CREDITS);
  localparam logic signed [ACC_W-1:0] RF_MAX = ACC_W'((2 ** (RF_W - 1)) - 1);
  localparam logic signed [ACC_W-1:0] RF_MIN = -ACC_W'(2 ** (RF_W - 1));

  typedef logic signed [QUAD_W-1:0] quad_t;

  typedef struct packed {
    ctx_t ctx;
    logic [SLOT_W-1:0] slot;
    depth_t depth;
    logic line_end;
    logic tag_only;
    line_flags_t flags;
  } frame_tag_t;

  // input register
  logic in_valid_q;
  logic in_first_q;
  logic in_last_q;
  prod_t [LANES-1:0] lane_q;
  frame_tag_t tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    in_first_q <= in_first;
    in_last_q <= in_last;
    lane_q <= in_lane;
    tag_q <= '{
        ctx: in_ctx,
        slot: in_slot,
        depth: in_depth,
        line_end: in_line_end,
        tag_only: in_tag_only,
        flags: in_flags
    };
  end

  // adder tree, first two levels
  logic quad_valid_q;
  logic quad_first_q;
  logic quad_last_q;
  quad_t [QUADS-1:0] quad_q;
  frame_tag_t quad_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quad_valid_q <= 1'b0;
    end else begin
      quad_valid_q <= in_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    quad_first_q <= in_first_q;
    quad_last_q  <= in_last_q;
    quad_tag_q   <= tag_q;
    for (int q = 0; q < QUADS; q++) begin
      quad_q[q] <= (QUAD_W'(lane_q[4*q]) + QUAD_W'(lane_q[4*q+1]))
                 + (QUAD_W'(lane_q[4*q+2]) + QUAD_W'(lane_q[4*q+3]));
    end
  end

  // adder tree, last two levels
  logic tree_valid_q;
  logic tree_first_q;
  logic tree_last_q;
  logic signed [TREE_W-1:0] tree_q;
  frame_tag_t tree_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tree_valid_q <= 1'b0;
    end else begin
      tree_valid_q <= quad_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    tree_first_q <= quad_first_q;
    tree_last_q <= quad_last_q;
    tree_tag_q <= quad_tag_q;
    tree_q <= (TREE_W'(quad_q[0]) + TREE_W'(quad_q[1])) + (TREE_W'(quad_q[2]) + TREE_W'(quad_q[3]));
  end

  // pass accumulation
  logic acc_done_q;
  acc_t acc_q;
  frame_tag_t acc_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_done_q <= 1'b0;
    end else begin
      acc_done_q <= tree_valid_q && tree_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (tree_valid_q) begin
      acc_q <= tree_first_q ? ACC_W'(tree_q) : acc_q + ACC_W'(tree_q);
      acc_tag_q <= tree_tag_q;
    end
  end

  // rounding term
  logic [SHIFT_W-1:0] shift;
  acc_t bias;

  assign shift = rf_shift[acc_tag_q.ctx];
  assign bias  = (shift == '0) ? '0 : (ACC_W'(1) << (shift - 1'b1));

  logic round_valid_q;
  logic [SHIFT_W-1:0] round_shift_q;
  acc_t round_q;
  frame_tag_t round_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      round_valid_q <= 1'b0;
    end else begin
      round_valid_q <= acc_done_q;
    end
  end

  always_ff @(posedge clk) begin
    round_shift_q <= shift;
    round_q <= acc_q + bias;
    round_tag_q <= acc_tag_q;
  end

  // shift and saturate
  acc_t shifted;
  rf_t  rf;

  assign shifted = round_q >>> round_shift_q;

  always_comb begin
    if (shifted > RF_MAX) begin
      rf = RF_MAX[RF_W-1:0];
    end else if (shifted < RF_MIN) begin
      rf = RF_MIN[RF_W-1:0];
    end else begin
      rf = shifted[RF_W-1:0];
    end
  end

  // result queue
  sum_entry_t result;
  logic [QUEUE_W:0] count;

  assign result = '{
          rf: rf,
          ctx: round_tag_q.ctx,
          slot: round_tag_q.slot,
          depth: round_tag_q.depth,
          line_end: round_tag_q.line_end,
          tag_only: round_tag_q.tag_only,
          flags: round_tag_q.flags
      };

  hbf_fifo #(
      .DEPTH(SUM_CREDITS),
      .WIDTH($bits(sum_entry_t))
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (round_valid_q),
      .push_data(result),
      .pop      (pop),
      .count    (count),
      .head     (head)
  );

  assign head_valid = (count != '0);

endmodule
