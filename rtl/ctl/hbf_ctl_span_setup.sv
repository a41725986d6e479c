module hbf_ctl_span_setup
  import hbf_pkg::*;
  import hbf_geom_pkg::*;
  import hbf_ctl_span_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // event constants, held for the walk of an entry
    input tx_mode_e tx_mode,
    input logic [PROBE_W-1:0] probe,
    input depth_t samples,
    input logic [ELEMENT_COUNT_W-1:0] lane_elements,
    input logic [SCALE_W-1:0] scale,
    input logic signed [DIR_W-1:0] tx_sine,
    input logic signed [DIR_W-1:0] tx_cosine,
    input logic signed [COORD_W-1:0] source_x,
    input logic signed [COORD_W-1:0] source_z,
    input logic signed [COORD_W-1:0] origin_x,
    input logic signed [DELAY_OFFSET_W-1:0] delay_offset,

    // one line, one every ROOTS cycles
    input logic req_valid,
    output logic req_ready,
    input line_const_t req_line,
    input line_t req_tag,

    output logic element_re,
    output logic [ELEMENT_ADDR_W-1:0] element_raddr,
    input pos_t element_x,
    input pos_t element_z,

    // shared square root
    output logic root_valid,
    output logic [ROOT_IN_W-1:0] root_operand,
    output root_tag_t root_tag,
    input logic result_valid,
    input logic [ROOT_W-1:0] result_root,
    input root_tag_t result_tag,

    output logic setup_valid,
    output line_bounds_t setup
);

  localparam int unsigned AXIS_W = SPAN_AXIS_W;
  localparam int unsigned PRODUCT_W = 2 * AXIS_W;
  localparam int unsigned ROOTS = 8;
  localparam int unsigned SLOT_INDEX_W = $clog2(ROOTS);
  localparam int unsigned REACH = 4;
  localparam int unsigned CENTER_W = 26;
  localparam int unsigned SCALED_W = POS_W + SCALE_W + 1;
  localparam int unsigned DEPTH_MUL_W = DEPTH_W + 1;
  localparam int unsigned PENDING = 8;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned DELAY_SUM_W = TX_W + 2;
  localparam int unsigned FOCAL_JUMP_SHIFT = 8;
  localparam int unsigned FOCAL_JUMP_MARGIN = 2;
  localparam int unsigned FIRST_BOUND_MARGIN = 5;
  localparam int unsigned OFFSET_STEPS = 8;
  localparam int unsigned BASE_SHIFT = TX_FRAC - COORD_FRAC;
  localparam int unsigned DISTANCE_SHIFT = TX_FRAC - DIST_FRAC;

  // the root of a tracked distance R(D2) takes D2 >> 8 and rounds the root
  // by one bit; the speed takes (n2 >> 22) + 1 as it is
  localparam int unsigned TRACK_SHIFT = 8;

  // roots of a line, one slot each
  localparam int unsigned S_SOURCE = 0;
  localparam int unsigned S_BASE = 1;
  localparam int unsigned S_SPEED = 2;
  localparam int unsigned S_FOCAL = 3;
  localparam int unsigned S_ELEMENT = 4;

  typedef struct packed {
    line_t line;
    logic before_focal;
    logic focal_inside;
    logic [REACH-1:0] element_valid;
    logic signed [TX_W-1:0] plane;
    logic [SPEED_W-1:0] speed2;
  } pending_t;

  logic busy;
  logic [SLOT_INDEX_W-1:0] slot;
  line_const_t line;
  line_t tag;

  assign req_ready = !busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      slot <= '0;
    end else if (req_valid && req_ready) begin
      busy <= 1'b1;
      slot <= '0;
    end else if (busy) begin
      slot <= slot + 1'b1;
      if (slot == SLOT_INDEX_W'(ROOTS - 1)) busy <= 1'b0;
    end
    if (req_valid && req_ready) begin
      line <= req_line;
      tag  <= req_tag;
    end
  end

  // elements within one and a half elements of the clamped aperture centre
  logic signed [CENTER_W-1:0] centre;
  logic signed [CENTER_W-1:0] centre_top;
  logic signed [CENTER_W-1:0] window_first;
  logic [REACH-1:0] element_valid;
  logic signed [CENTER_W-1:0] element_index[REACH];

  assign centre_top = CENTER_W'({1'b0, lane_elements} - 9'd1) <<< CENTER_FRAC_W;

  always_comb begin
    centre = CENTER_W'(line.ap_center0);
    if (centre > centre_top) centre = centre_top;
    if (centre < 0) centre = '0;
    window_first = (centre - CENTER_W'(FIRST_BOUND_REACH) + CENTER_W'((1 << CENTER_FRAC_W) - 1)) >>>
        CENTER_FRAC_W;
    for (int k = 0; k < REACH; k++) begin
      element_index[k] = window_first + CENTER_W'(k);
      element_valid[k] = element_index[k] >= 0 &&
          element_index[k] < CENTER_W'({1'b0, lane_elements}) &&
          (element_index[k] <<< CENTER_FRAC_W) <= centre + CENTER_W'(FIRST_BOUND_REACH);
    end
  end

  assign element_re = busy && slot < SLOT_INDEX_W'(REACH);
  assign element_raddr = {probe, element_index[slot[1:0]][ELEMENT_W-1:0]};

  // element k is scaled in slot k + 3 and used in slot k + 4
  logic signed [SCALED_W-1:0] scaled_x;
  logic signed [SCALED_W-1:0] scaled_z;
  logic signed [  AXIS_W-1:0] held_x;
  logic signed [  AXIS_W-1:0] held_z;

  hbf_geom_mul #(
      .A_W(POS_W),
      .B_W(SCALE_W + 1)
  ) u_scale_x (
      .clk    (clk),
      .a      (element_x),
      .b      ({1'b0, scale}),
      .product(scaled_x)
  );

  hbf_geom_mul #(
      .A_W(POS_W),
      .B_W(SCALE_W + 1)
  ) u_scale_z (
      .clk    (clk),
      .a      (element_z),
      .b      ({1'b0, scale}),
      .product(scaled_z)
  );

  always_ff @(posedge clk) begin
    held_x <= AXIS_W'((scaled_x + (1 <<< (SCALE_SHIFT - 1))) >>> SCALE_SHIFT);
    held_z <= AXIS_W'((scaled_z + (1 <<< (SCALE_SHIFT - 1))) >>> SCALE_SHIFT);
  end

  // focal point and the plane-wave term at depth 0
  logic signed [DEPTH_MUL_W+DIR_W-1:0] focal_product_x;
  logic signed [DEPTH_MUL_W+DIR_W-1:0] focal_product_z;
  logic signed [PRODUCT_W-1:0] plane_product[2];
  logic signed [AXIS_W-1:0] plane_in[2];
  logic signed [AXIS_W-1:0] plane_weight[2];
  logic signed [AXIS_W-1:0] plane_held[2];

  hbf_geom_mul #(
      .A_W(DEPTH_MUL_W),
      .B_W(DIR_W)
  ) u_focal_x (
      .clk    (clk),
      .a      ({1'b0, line.focal_sample}),
      .b      (line.dir_x),
      .product(focal_product_x)
  );

  hbf_geom_mul #(
      .A_W(DEPTH_MUL_W),
      .B_W(DIR_W)
  ) u_focal_z (
      .clk    (clk),
      .a      ({1'b0, line.focal_sample}),
      .b      (line.dir_z),
      .product(focal_product_z)
  );

  assign plane_in[0] = AXIS_W'(line.origin_x) - AXIS_W'(origin_x);
  assign plane_in[1] = AXIS_W'(line.origin_z);
  assign plane_weight[0] = AXIS_W'(tx_sine);
  assign plane_weight[1] = AXIS_W'(tx_cosine);

  // the plane term is needed only in the last slot, so its subtract gets a
  // register of its own ahead of the multiplier
  always_ff @(posedge clk) begin
    plane_held <= plane_in;
  end

  for (genvar k = 0; k < 2; k++) begin : g_plane
    hbf_geom_mul #(
        .A_W(AXIS_W),
        .B_W(AXIS_W)
    ) u_mul (
        .clk    (clk),
        .a      (plane_held[k]),
        .b      (plane_weight[k]),
        .product(plane_product[k])
    );
  end

  // the pair (u, v) of each slot
  logic signed [AXIS_W-1:0] pair_u;
  logic signed [AXIS_W-1:0] pair_v;
  logic signed [AXIS_W-1:0] focal_x;
  logic signed [AXIS_W-1:0] focal_z;
  logic signed [AXIS_W-1:0] focal_u;
  logic signed [AXIS_W-1:0] focal_v;

  assign focal_x = AXIS_W'(line.origin_x) +
      AXIS_W'((focal_product_x + (1 <<< (STEP_SHIFT - 1))) >>> STEP_SHIFT);
  assign focal_z = AXIS_W'(line.origin_z) +
      AXIS_W'((focal_product_z + (1 <<< (STEP_SHIFT - 1))) >>> STEP_SHIFT);

  // the focal pair is registered at the end of slot 2, once the focal
  // products have settled, to keep its adds out of the squaring multipliers
  always_ff @(posedge clk) begin
    focal_u <= focal_x - AXIS_W'(source_x);
    focal_v <= focal_z - AXIS_W'(source_z);
  end

  always_comb begin
    case (slot)
      SLOT_INDEX_W'(S_SOURCE): begin
        pair_u = AXIS_W'(line.origin_x) - AXIS_W'(source_x);
        pair_v = AXIS_W'(line.origin_z) - AXIS_W'(source_z);
      end
      SLOT_INDEX_W'(S_BASE): begin
        pair_u = (AXIS_W'(source_x) - AXIS_W'(origin_x)) <<< 1;
        pair_v = AXIS_W'(source_z) <<< 1;
      end
      SLOT_INDEX_W'(S_SPEED): begin
        pair_u = AXIS_W'(line.dir_x);
        pair_v = AXIS_W'(line.dir_z);
      end
      SLOT_INDEX_W'(S_FOCAL): begin
        pair_u = focal_u;
        pair_v = focal_v;
      end
      default: begin
        pair_u = AXIS_W'(line.origin_x) - held_x;
        pair_v = AXIS_W'(line.origin_z) - held_z;
      end
    endcase
  end

  // squares and the operand of each slot
  logic signed [AXIS_W-1:0] held_u;
  logic signed [AXIS_W-1:0] held_v;
  logic signed [PRODUCT_W-1:0] square_u;
  logic signed [PRODUCT_W-1:0] square_v;
  logic valid_q[4];
  logic [SLOT_INDEX_W-1:0] slot_q[4];
  line_t tag_q[4];
  logic [SUM_W-1:0] square_sum;
  logic [SUM_W-1:0] operand;

  // the pair is registered ahead of the squaring multipliers, because the
  // subtract and slot multiplexer do not fit in their first stage at 3.0 ns
  always_ff @(posedge clk) begin
    held_u <= pair_u;
    held_v <= pair_v;
  end

  hbf_geom_mul #(
      .A_W(AXIS_W),
      .B_W(AXIS_W)
  ) u_square_u (
      .clk    (clk),
      .a      (held_u),
      .b      (held_u),
      .product(square_u)
  );

  hbf_geom_mul #(
      .A_W(AXIS_W),
      .B_W(AXIS_W)
  ) u_square_v (
      .clk    (clk),
      .a      (held_v),
      .b      (held_v),
      .product(square_v)
  );

  assign square_sum = SUM_W'(unsigned'(square_u)) + SUM_W'(unsigned'(square_v));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < 4; k++) valid_q[k] <= 1'b0;
    end else begin
      valid_q[0] <= busy;
      valid_q[1] <= valid_q[0];
      valid_q[2] <= valid_q[1];
      valid_q[3] <= valid_q[2];
    end
    slot_q[0] <= slot;
    slot_q[1] <= slot_q[0];
    slot_q[2] <= slot_q[1];
    tag_q[0]  <= tag;
    tag_q[1]  <= tag_q[0];
    tag_q[2]  <= tag_q[1];
    case (slot_q[2])
      SLOT_INDEX_W'(S_BASE): operand <= square_sum;
      SLOT_INDEX_W'(S_SPEED): operand <= (square_sum >> S2_SHIFT) + SUM_W'(1);
      default: operand <= square_sum >> TRACK_SHIFT;
    endcase
    slot_q[3] <= slot_q[2];
    tag_q[3]  <= tag_q[2];
  end

  // an operand past the root range saturates
  assign root_valid = valid_q[3];
  assign root_operand = (operand[SUM_W-1:ROOT_IN_W] != '0) ? '1 : operand[ROOT_IN_W-1:0];
  assign root_tag.kind = ROOT_SETUP;
  assign root_tag.line = LINE_W'(slot_q[3]);

  // lines wait here for their roots
  pending_t pending_in;
  logic [$bits(pending_t)-1:0] pending_bits;
  logic [$clog2(PENDING):0] pending_count;
  pending_t finished;
  logic [SPEED_W-1:0] speed2;
  logic finish;

  always_ff @(posedge clk) begin
    if (busy && slot_q[2] == SLOT_INDEX_W'(S_SPEED) && valid_q[2]) begin
      speed2 <= SPEED_W'((square_sum >> S2_SHIFT) + SUM_W'(1));
    end
  end

  always_comb begin
    pending_in.line = tag;
    pending_in.before_focal = line.focal_sample != '0;
    pending_in.focal_inside = line.focal_sample != '0 && line.focal_sample < samples;
    pending_in.element_valid = element_valid;
    pending_in.plane = TX_W'(((PRODUCT_W + 1)'(plane_product[0]) +
                                      (PRODUCT_W + 1)'(plane_product[1]) +
                                      (PRODUCT_W + 1)'(1 <<< (PLANE_SHIFT - 1))) >>> PLANE_SHIFT);
    pending_in.speed2 = speed2;
  end

  hbf_fifo #(
      .DEPTH(PENDING),
      .WIDTH($bits(pending_t))
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (busy && slot == SLOT_INDEX_W'(ROOTS - 1)),
      .push_data(pending_in),
      .pop      (finish),
      .count    (pending_count),
      .head     (pending_bits)
  );

  assign finished = pending_t'(pending_bits);

  // roots of a line, all in consecutive cycles
  logic [ROOT_W-1:0] root[ROOTS];
  logic last_root;

  assign last_root = result_valid && result_tag.kind == ROOT_SETUP &&
      result_tag.line == LINE_W'(ROOTS - 1);

  always_ff @(posedge clk) begin
    if (result_valid && result_tag.kind == ROOT_SETUP) begin
      root[result_tag.line[SLOT_INDEX_W-1:0]] <= result_root;
    end
    if (!rst_n) begin
      finish <= 1'b0;
    end else begin
      finish <= last_root;
    end
  end

  // first window end and focal jump of the line
  logic [ROOT_W-1:0] source_distance;
  logic [ROOT_W-1:0] base_root;
  logic [ROOT_W-1:0] focal_distance;
  logic [ROOT_W-1:0] largest;
  logic signed [DELAY_SUM_W-1:0] base;
  logic signed [DELAY_SUM_W-1:0] transmit;
  logic signed [DELAY_SUM_W-1:0] delay_sum;
  logic signed [DELAY_SUM_W-1:0] delay_floor;
  logic [ROUND_SHIFT-1:0] delay_rest;
  logic signed [DELAY_SUM_W-1:0] delay;
  logic round_up;
  logic unused_pending;

  assign unused_pending = ^{pending_count, result_tag.line, line.s2, line.ap_center_step};

  always_comb begin
    source_distance = (root[S_SOURCE] + ROOT_W'(1)) >> 1;
    base_root = (root[S_BASE] + ROOT_W'(1)) >> 1;
    focal_distance = (root[S_FOCAL] + ROOT_W'(1)) >> 1;
    largest = '0;
    for (int k = 0; k < REACH; k++) begin
      logic [ROOT_W-1:0] distance;
      distance = (root[S_ELEMENT+k] + ROOT_W'(1)) >> 1;
      if (finished.element_valid[k] && distance > largest) largest = distance;
    end

    base = DELAY_SUM_W'({1'b0, base_root}) <<< BASE_SHIFT;
    case (tx_mode)
      TX_PLANE: transmit = DELAY_SUM_W'(finished.plane);
      TX_DIVERGING: transmit = -base + (DELAY_SUM_W'({1'b0, source_distance}) <<< DISTANCE_SHIFT);
      default: begin
        if (finished.before_focal) begin
          transmit = base - (DELAY_SUM_W'({1'b0, source_distance}) <<< DISTANCE_SHIFT);
        end else begin
          transmit = base + (DELAY_SUM_W'({1'b0, source_distance}) <<< DISTANCE_SHIFT);
        end
      end
    endcase

    // rounded half to even to 1/128 sample
    delay_sum = transmit + (DELAY_SUM_W'({1'b0, largest}) <<< DISTANCE_SHIFT);
    delay_floor = delay_sum >>> ROUND_SHIFT;
    delay_rest = delay_sum[ROUND_SHIFT-1:0];
    round_up = delay_rest > (ROUND_SHIFT)'(1 << (ROUND_SHIFT - 1)) ||
        (delay_rest == (ROUND_SHIFT)'(1 << (ROUND_SHIFT - 1)) && delay_floor[0]);
    delay = delay_floor + DELAY_SUM_W'(round_up) + DELAY_SUM_W'(OFFSET_STEPS) * DELAY_SUM_W'(delay_offset);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_valid <= 1'b0;
    end else begin
      setup_valid <= finish;
    end
    if (finish) begin
      setup.line <= finished.line;
      setup.first_bound <= DELAY_W'((delay >>> FRAC_W) + DELAY_SUM_W'(FIRST_BOUND_MARGIN));
      setup.focal_jump <= finished.focal_inside ?
          DELAY_W'((focal_distance >> FOCAL_JUMP_SHIFT) + ROOT_W'(FOCAL_JUMP_MARGIN)) : '0;
      setup.speed2 <= finished.speed2;
      setup.speed_root <= SPEED_ROOT_W'(root[S_SPEED]);
    end
  end

endmodule
