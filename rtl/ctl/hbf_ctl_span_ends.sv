module hbf_ctl_span_ends
  import hbf_pkg::*;
  import hbf_geom_pkg::*;
  import hbf_ctl_span_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // event constants, held for the walk of an entry
    input probe_kind_e kind,
    input logic [PROBE_W-1:0] probe,
    input logic [SCALE_W-1:0] scale,
    input logic signed [COORD_W-1:0] center_z,
    input logic signed [COORD_W-1:0] surface_z,

    // one line over one interval
    input logic req_valid,
    output logic req_ready,
    input station_t req_first,
    input station_t req_last,
    input interval_set_t req_set,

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

    output logic end_valid,
    output line_end_t line_end
);

  localparam int unsigned AXIS_W = SPAN_AXIS_W;
  localparam int unsigned PRODUCT_W = 2 * AXIS_W;
  localparam int unsigned SCALED_W = POS_W + SCALE_W + 1;
  localparam int unsigned ELEMENTS_READ = 4;
  localparam int unsigned ROOT_SLOTS = 2 * ELEMENTS_READ;
  localparam int unsigned ELEMENT_INDEX_W = ELEMENT_W;
  localparam int unsigned ROW_GUARD = 1 << 8;
  localparam int unsigned PENDING = 4;

  // slots of a request: element e is read in slot 2 e and scaled three slots
  // later, its two roots leave in slots 2 e + 4 and 2 e + 5, one per end,
  // the cross products of the convex test run after the last element, and
  // the request is queued for its roots in slot LAST_SLOT
  localparam int unsigned SCALE_DELAY = 3;
  localparam int unsigned CROSS_FIRST = 2 * (ELEMENTS_READ - 1) + SCALE_DELAY + 1;
  localparam int unsigned CROSS_STEPS = 5;
  localparam int unsigned PRODUCT_DELAY = 2;
  localparam int unsigned LAST_SLOT = CROSS_FIRST + CROSS_STEPS + PRODUCT_DELAY;
  localparam int unsigned STEP_W = $clog2(LAST_SLOT + 1);

  // elements of a request: counted ends, then weighted ends
  localparam int unsigned E_COUNTED_LOW = 0;
  localparam int unsigned E_COUNTED_HIGH = 1;
  localparam int unsigned E_WEIGHTED_LOW = 2;
  localparam int unsigned E_WEIGHTED_HIGH = 3;

  typedef struct packed {
    station_t first;
    station_t last;
    interval_set_t set;
  } request_t;

  typedef struct packed {
    request_t   request;
    logic [1:0] between;
  } pending_t;

  logic busy;
  logic [STEP_W-1:0] slot;
  request_t request;
  logic signed [END_W-1:0] element_index[ELEMENTS_READ];

  assign req_ready = !busy;
  assign element_index[E_COUNTED_LOW] = request.set.counted_low;
  assign element_index[E_COUNTED_HIGH] = request.set.counted_high;
  assign element_index[E_WEIGHTED_LOW] = request.set.weighted_low;
  assign element_index[E_WEIGHTED_HIGH] = request.set.weighted_high;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      slot <= '0;
    end else if (req_valid && req_ready) begin
      busy <= 1'b1;
      slot <= '0;
    end else if (busy) begin
      slot <= slot + 1'b1;
      if (slot == STEP_W'(LAST_SLOT)) busy <= 1'b0;
    end
    if (req_valid && req_ready) begin
      request.first <= req_first;
      request.last  <= req_last;
      request.set   <= req_set;
    end
  end

  assign element_re = busy && slot < STEP_W'(2 * ELEMENTS_READ) && !slot[0];
  assign element_raddr = {
    probe, element_index[slot[$clog2(2*ELEMENTS_READ)-1:1]][ELEMENT_INDEX_W-1:0]
  };

  // element scaling
  logic signed [SCALED_W-1:0] scaled_x;
  logic signed [SCALED_W-1:0] scaled_z;
  logic scaled_now;
  logic scaled_held;
  logic [1:0] scaled_element;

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

  // element e is scaled in slot 2 e + 3 and held for slot 2 e + 4
  assign scaled_now = busy && slot >= STEP_W'(SCALE_DELAY) &&
      slot < STEP_W'(2 * ELEMENTS_READ + SCALE_DELAY) && slot[0];
  assign scaled_element = 2'((slot - STEP_W'(SCALE_DELAY)) >> 1);

  logic signed [AXIS_W-1:0] element_scaled_x;
  logic signed [AXIS_W-1:0] element_scaled_z;
  logic signed [AXIS_W-1:0] held_x;
  logic signed [AXIS_W-1:0] held_z;
  logic signed [AXIS_W-1:0] weighted_x[2];
  logic signed [AXIS_W-1:0] weighted_z[2];

  assign element_scaled_x = AXIS_W'((scaled_x + (1 <<< (SCALE_SHIFT - 1))) >>> SCALE_SHIFT);
  assign element_scaled_z = AXIS_W'((scaled_z + (1 <<< (SCALE_SHIFT - 1))) >>> SCALE_SHIFT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scaled_held <= 1'b0;
    end else begin
      scaled_held <= scaled_now;
    end
    if (scaled_now) begin
      held_x <= element_scaled_x;
      held_z <= element_scaled_z;
    end
    if (scaled_now && scaled_element == 2'(E_WEIGHTED_LOW)) begin
      weighted_x[0] <= element_scaled_x;
      weighted_z[0] <= element_scaled_z;
    end
    if (scaled_now && scaled_element == 2'(E_WEIGHTED_HIGH)) begin
      weighted_x[1] <= element_scaled_x;
      weighted_z[1] <= element_scaled_z;
    end
  end

  // differences to the sample point of each end
  logic element_side;
  logic valid_v;
  logic [2:0] root_slot_v;
  logic signed [AXIS_W-1:0] delta_x;
  logic signed [AXIS_W-1:0] delta_z;
  logic signed [AXIS_W-1:0] element_now_x;
  logic signed [AXIS_W-1:0] element_now_z;

  assign element_side  = scaled_held;
  assign element_now_x = element_side ? held_x : element_scaled_x;
  assign element_now_z = element_side ? held_z : element_scaled_z;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_v <= 1'b0;
    end else begin
      valid_v <= scaled_now || scaled_held;
    end
    root_slot_v <= {scaled_element, element_side};
    if (element_side) begin
      delta_x <= AXIS_W'(request.last.point_x) - element_now_x;
      delta_z <= AXIS_W'(request.last.point_z) - element_now_z;
    end else begin
      delta_x <= AXIS_W'(request.first.point_x) - element_now_x;
      delta_z <= AXIS_W'(request.first.point_z) - element_now_z;
    end
  end

  logic signed [PRODUCT_W-1:0] square_x;
  logic signed [PRODUCT_W-1:0] square_z;

  hbf_geom_mul #(
      .A_W(AXIS_W),
      .B_W(AXIS_W)
  ) u_square_x (
      .clk    (clk),
      .a      (delta_x),
      .b      (delta_x),
      .product(square_x)
  );

  hbf_geom_mul #(
      .A_W(AXIS_W),
      .B_W(AXIS_W)
  ) u_square_z (
      .clk    (clk),
      .a      (delta_z),
      .b      (delta_z),
      .product(square_z)
  );

  logic valid_q[2];
  logic [2:0] slot_q[2];
  logic [PRODUCT_W:0] square_sum;

  assign square_sum = (PRODUCT_W + 1)'(unsigned'(square_x)) + (PRODUCT_W + 1)'(unsigned'(square_z));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q[0] <= 1'b0;
      valid_q[1] <= 1'b0;
    end else begin
      valid_q[0] <= valid_v;
      valid_q[1] <= valid_q[0];
    end
    slot_q[0] <= root_slot_v;
    slot_q[1] <= slot_q[0];
  end

  // an operand past the root range saturates
  assign root_valid = valid_q[1];
  assign root_operand = (square_sum[PRODUCT_W:ROOT_IN_W] != '0) ? '1 : square_sum[ROOT_IN_W-1:0];
  assign root_tag.kind = ROOT_ELEMENT;
  assign root_tag.line = LINE_W'(slot_q[1]);

  // the convex test of the weighted ends, one cross product a slot
  logic signed [AXIS_W-1:0] cross_a[2];
  logic signed [AXIS_W-1:0] cross_b[2];
  logic signed [AXIS_W-1:0] next_a[2];
  logic signed [AXIS_W-1:0] next_b[2];
  logic signed [PRODUCT_W-1:0] cross_product[2];
  logic signed [PRODUCT_W:0] cross_value;
  logic [STEP_W-1:0] cross_step;
  logic [STEP_W-1:0] cross_done;
  logic signed [AXIS_W-1:0] centre_first_z;
  logic signed [AXIS_W-1:0] centre_last_z;
  logic signed [AXIS_W-1:0] weighted_low_z;
  logic signed [AXIS_W-1:0] weighted_high_z;
  logic arc_positive;
  logic [1:0] to_first_sign[2];
  logic [1:0] to_last_sign[2];

  // The operands of a step are formed a slot ahead into cross_a and cross_b
  // to keep the subtracts and the step mux out of the multiplier's first
  // stage. The arc goes second because the weighted high element is not held
  // until the slot after the first operands are formed.
  assign cross_step = slot - STEP_W'(CROSS_FIRST - 1);
  assign cross_done = slot - STEP_W'(CROSS_FIRST + PRODUCT_DELAY);
  assign centre_first_z = AXIS_W'(request.first.point_z) - AXIS_W'(center_z);
  assign centre_last_z = AXIS_W'(request.last.point_z) - AXIS_W'(center_z);
  assign weighted_low_z = weighted_z[0] - AXIS_W'(center_z);
  assign weighted_high_z = weighted_z[1] - AXIS_W'(center_z);

  // X0 x P at the first end, u x v = ux vz - uz vx for the arc, P x X1, then
  // X0 x P and P x X1 at the last end
  always_comb begin
    next_a[0] = weighted_x[0];
    next_b[0] = weighted_high_z;
    next_a[1] = weighted_low_z;
    next_b[1] = weighted_x[1];
    case (cross_step)
      STEP_W'(0): begin
        next_b[0] = centre_first_z;
        next_b[1] = AXIS_W'(request.first.point_x);
      end
      STEP_W'(2): begin
        next_a[0] = AXIS_W'(request.first.point_x);
        next_b[0] = weighted_high_z;
        next_a[1] = centre_first_z;
        next_b[1] = weighted_x[1];
      end
      STEP_W'(3): begin
        next_b[0] = centre_last_z;
        next_b[1] = AXIS_W'(request.last.point_x);
      end
      STEP_W'(4): begin
        next_a[0] = AXIS_W'(request.last.point_x);
        next_b[0] = weighted_high_z;
        next_a[1] = centre_last_z;
        next_b[1] = weighted_x[1];
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (busy && cross_step < STEP_W'(CROSS_STEPS)) begin
      cross_a <= next_a;
      cross_b <= next_b;
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_cross
    hbf_geom_mul #(
        .A_W(AXIS_W),
        .B_W(AXIS_W)
    ) u_mul (
        .clk    (clk),
        .a      (cross_a[k]),
        .b      (cross_b[k]),
        .product(cross_product[k])
    );
  end

  assign cross_value = (PRODUCT_W + 1)'(cross_product[0]) - (PRODUCT_W + 1)'(cross_product[1]);

  always_ff @(posedge clk) begin
    if (busy) begin
      case (cross_done)
        STEP_W'(0): to_first_sign[0] <= {cross_value >= 0, cross_value <= 0};
        STEP_W'(1): arc_positive <= cross_value >= 0;
        STEP_W'(2): to_last_sign[0] <= {cross_value >= 0, cross_value <= 0};
        STEP_W'(3): to_first_sign[1] <= {cross_value >= 0, cross_value <= 0};
        STEP_W'(4): to_last_sign[1] <= {cross_value >= 0, cross_value <= 0};
        default: ;
      endcase
    end
  end

  // the point lies beside the weighted elements at each end
  logic signed [AXIS_W-1:0] end_x[2];
  pending_t pending_in;

  assign end_x[0] = AXIS_W'(request.first.point_x);
  assign end_x[1] = AXIS_W'(request.last.point_x);

  always_comb begin
    pending_in.request = request;
    for (int side = 0; side < 2; side++) begin
      if (kind == PROBE_CONVEX) begin
        pending_in.between[side] = arc_positive ?
            (to_first_sign[side][1] && to_last_sign[side][1]) :
            (to_first_sign[side][0] && to_last_sign[side][0]);
      end else begin
        pending_in.between[side] = (weighted_x[0] <= end_x[side] && end_x[side] <= weighted_x[1]) ||
            (weighted_x[1] <= end_x[side] && end_x[side] <= weighted_x[0]);
      end
    end
  end

  // requests wait here for their roots
  logic [$bits(pending_t)-1:0] pending_bits;
  logic [$clog2(PENDING):0] pending_count;
  pending_t finished;
  logic finish;

  hbf_fifo #(
      .DEPTH(PENDING),
      .WIDTH($bits(pending_t))
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (busy && slot == STEP_W'(LAST_SLOT)),
      .push_data(pending_in),
      .pop      (finish),
      .count    (pending_count),
      .head     (pending_bits)
  );

  assign finished = pending_t'(pending_bits);

  // distances of the request, all eight in consecutive cycles
  logic [ROOT_W-1:0] distance[ROOT_SLOTS];
  logic last_root;

  assign last_root = result_valid && result_tag.kind == ROOT_ELEMENT &&
      result_tag.line == LINE_W'(ROOT_SLOTS - 1);

  always_ff @(posedge clk) begin
    if (result_valid && result_tag.kind == ROOT_ELEMENT) begin
      distance[result_tag.line[2:0]] <= result_root;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish <= 1'b0;
    end else begin
      finish <= last_root;
    end
  end

  logic signed [AXIS_W-1:0] point_z[2];
  logic signed [AXIS_W-1:0] radial[2];
  logic signed [AXIS_W-1:0] transmit[2];
  logic unused_pending;

  assign point_z[0] = AXIS_W'(finished.request.first.point_z);
  assign point_z[1] = AXIS_W'(finished.request.last.point_z);
  assign radial[0] = finished.request.first.radial;
  assign radial[1] = finished.request.last.radial;
  assign transmit[0] = finished.request.first.transmit;
  assign transmit[1] = finished.request.last.transmit;
  assign unused_pending = ^{pending_count, result_tag.line};

  for (genvar side = 0; side < 2; side++) begin : g_side
    logic [ROOT_W-1:0] counted_far;
    logic [ROOT_W-1:0] weighted_far;
    logic [ROOT_W-1:0] weighted_near;
    logic signed [AXIS_W-1:0] near;
    logic signed [AXIS_W-1:0] least;

    always_comb begin
      counted_far = (distance[2*E_COUNTED_LOW+side] > distance[2*E_COUNTED_HIGH+side]) ?
          distance[2*E_COUNTED_LOW+side] : distance[2*E_COUNTED_HIGH+side];
      weighted_far = (distance[2*E_WEIGHTED_LOW+side] > distance[2*E_WEIGHTED_HIGH+side]) ?
          distance[2*E_WEIGHTED_LOW+side] : distance[2*E_WEIGHTED_HIGH+side];
      weighted_near = (distance[2*E_WEIGHTED_LOW+side] < distance[2*E_WEIGHTED_HIGH+side]) ?
          distance[2*E_WEIGHTED_LOW+side] : distance[2*E_WEIGHTED_HIGH+side];

      if (!finished.between[side]) begin
        near = AXIS_W'({1'b0, weighted_near});
      end else if (kind == PROBE_CONVEX) begin
        near = radial[side];
      end else begin
        near = point_z[side] - AXIS_W'(surface_z);
      end
      if (near < 0) near = '0;
      least = (near < AXIS_W'({1'b0, weighted_near})) ? near : AXIS_W'({1'b0, weighted_near});
    end

    always_ff @(posedge clk) begin
      if (finish) begin
        line_end.counted_high[side] <= VALUE_W'(transmit[side]) + VALUE_W'({1'b0, counted_far}) +
            VALUE_W'(ROW_GUARD) + VALUE_W'(finished.request.set.sag_high);
        line_end.weighted_high[side] <= VALUE_W'(transmit[side]) + VALUE_W'({1'b0, weighted_far}) +
            VALUE_W'(ROW_GUARD) + VALUE_W'(finished.request.set.sag_high);
        line_end.weighted_low[side] <= VALUE_W'(transmit[side]) + VALUE_W'(least) -
            VALUE_W'(ROW_GUARD) - VALUE_W'(finished.request.set.sag_low);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_valid <= 1'b0;
    end else begin
      end_valid <= finish;
    end
    if (finish) begin
      line_end.line <= finished.request.first.line;
      line_end.counted <= finished.request.set.counted;
      line_end.weighted <= finished.request.set.weighted;
      line_end.on_array <= finished.request.set.on_array;
    end
  end

endmodule
