module hbf_ctl_span_cone
  import hbf_pkg::*;
  import hbf_geom_pkg::*;
  import hbf_ctl_span_cone_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // event constants, held for the whole walk of an entry
    input probe_kind_e kind,
    input logic [PROBE_W-1:0] probe,
    input logic [ELEMENT_COUNT_W-1:0] lane_elements,
    input logic [SCALE_W-1:0] scale,
    input logic [DIR_COS_W-1:0] dir_cos,
    input logic signed [COORD_W-1:0] center_z,

    // one line at one checkpoint
    input logic req_valid,
    output logic req_ready,
    input line_const_t req_line,
    input depth_t req_depth,
    input line_t req_tag,

    // element table reads
    output logic element_re[CONE_READS],
    output logic [ELEMENT_ADDR_W-1:0] element_raddr[CONE_READS],
    input pos_t element_x[CONE_READS],
    input pos_t element_z[CONE_READS],
    input logic signed [NORMAL_W-1:0] element_nx[CONE_READS],
    input logic signed [NORMAL_W-1:0] element_nz[CONE_READS],

    // directivity range [dir_low, dir_high] in request order
    output logic dir_valid,
    output line_t dir_tag,
    output logic signed [CONE_INDEX_W-1:0] dir_low,
    output logic signed [CONE_INDEX_W-1:0] dir_high
);

  localparam int unsigned LAST = CONE_LOOP - 1;
  localparam int unsigned DEPTH_MUL_W = DEPTH_W + 1;
  localparam int unsigned STEP_PRODUCT_W = DEPTH_MUL_W + DIR_W;
  localparam int unsigned OFFSET_MUL_W = CONE_OFFSET_W + 1;
  localparam int unsigned OFFSET_SQ_W = 2 * OFFSET_MUL_W;
  localparam int unsigned CURVE_PRODUCT_W = OFFSET_SQ_W + S2_W + 1;
  localparam int unsigned VEC_W = COORD_W + 1;
  localparam int unsigned PLACE_W = 2 * VEC_W;
  localparam int unsigned FRONT_STAGES = 5;
  localparam int unsigned PLACE_STAGE = CONE_READ_LAT + CONE_SCALED_LAT;
  localparam int unsigned AFTER_STAGE = PLACE_STAGE + 5;
  localparam int unsigned CONTEXT_STAGE = CONE_READ_LAT + 1;
  localparam logic [CONE_PASS_W-1:0] PASS_LAST = CONE_PASS_W'(CONE_PASSES - 1);

  // The tokens are packed so that synthesis keeps them as flip-flops. As an
  // unpacked array the flow infers a memory past its 4,096-bit limit.
  logic valid[CONE_LOOP];
  cone_token_t [CONE_LOOP-1:0] token;
  logic [CONE_SLOT_W-1:0] slot_count;
  logic [CONE_BOUND_W-1:0] last_element;

  assign last_element = CONE_BOUND_W'(lane_elements) - 1'b1;

  // result of a pass and the next state of its request
  cone_token_t back;
  cone_state_t next;
  logic eval_valid;
  logic eval_ok[CONE_READS];
  logic eval_less;
  logic carry_on;
  logic [CONE_BOUND_W-1:0] least;
  logic [CONE_BOUND_W-1:0] pivot;
  logic [CONE_BOUND_W-1:0] element[CONE_READS];
  logic above_inside;
  logic below_inside;
  logic pivot_found;

  assign back = token[LAST];
  assign carry_on = valid[LAST] && back.pass != PASS_LAST;
  assign req_ready = !carry_on;

  always_comb begin
    next  = back.state;
    least = CONE_BOUND_W'(back.state.least);
    pivot = CONE_BOUND_W'(back.state.pivot);
    for (int r = 0; r < CONE_READS; r++) begin
      element[r] = CONE_BOUND_W'(back.element[r]);
    end
    above_inside = 1'b0;
    below_inside = 1'b0;
    pivot_found  = back.state.found;

    if (back.pass == CONE_PASS_W'(CONE_PASS_ENDS)) begin
      next.first_ok = eval_ok[0];
      next.last_ok  = eval_ok[1];
    end else if (back.pass < CONE_PASS_W'(CONE_PASS_PIVOT)) begin
      if (back.state.upper_low < back.state.upper_high) begin
        if (eval_less) begin
          next.upper_low = element[0] + 1'b1;
        end else begin
          next.upper_high = element[0];
        end
      end
    end else if (back.pass == CONE_PASS_W'(CONE_PASS_PIVOT)) begin
      // candidates m, m + 1 and m - 1 in that order, where the second read
      // held m + 1, or m - 1 at the last element
      least = back.state.upper_low;
      above_inside = least + 1'b1 < CONE_BOUND_W'(lane_elements);
      below_inside = least != '0;
      next.least = CONE_ELEMENT_W'(least);
      next.after = back.state.after && (above_inside || below_inside);
      if (eval_ok[0]) begin
        next.pivot = CONE_ELEMENT_W'(least);
        next.found = 1'b1;
      end else if (eval_ok[1] && (above_inside || below_inside)) begin
        next.pivot = back.element[1];
        next.found = 1'b1;
      end
    end else if (back.pass == CONE_PASS_W'(CONE_PASS_BELOW)) begin
      above_inside = least + 1'b1 < CONE_BOUND_W'(lane_elements);
      below_inside = least != '0;
      if (!back.state.found && above_inside && below_inside && eval_ok[0]) begin
        pivot = least - 1'b1;
        pivot_found = 1'b1;
      end
      next.pivot = CONE_ELEMENT_W'(pivot);
      next.found = pivot_found;
      next.upper_low = back.state.last_ok ? last_element : pivot;
      next.upper_high = last_element;
      next.lower_low = '0;
      next.lower_high = back.state.first_ok ? '0 : pivot;
    end else begin
      if (back.state.upper_high - back.state.upper_low > CONE_BOUND_W'(1)) begin
        if (eval_ok[0]) begin
          next.upper_low = element[0];
        end else begin
          next.upper_high = element[0];
        end
      end
      if (back.state.lower_high - back.state.lower_low > CONE_BOUND_W'(1)) begin
        if (eval_ok[1]) begin
          next.lower_high = element[1];
        end else begin
          next.lower_low = element[1];
        end
      end
    end
  end

  // entry of a request, or the next pass of one in the loop
  cone_token_t fresh;
  cone_state_t start;

  always_comb begin
    start = '0;
    start.upper_high = last_element;
    fresh = '0;
    fresh.fresh = 1'b1;
    fresh.slot = slot_count;
    fresh.tag = req_tag;
    fresh.state = start;
  end

  line_const_t front_line[FRONT_STAGES];
  depth_t front_depth;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid[0]   <= 1'b0;
      slot_count <= '0;
    end else begin
      valid[0]   <= carry_on || req_valid;
      slot_count <= (slot_count == CONE_SLOT_W'(LAST)) ? '0 : slot_count + 1'b1;
    end
    if (carry_on) begin
      token[0] <= '{
          fresh: 1'b0,
          pass: back.pass + 1'b1,
          slot: back.slot,
          tag: back.tag,
          state: next,
          element: back.element
      };
    end else begin
      token[0] <= fresh;
    end
    front_line[0] <= req_line;
    front_depth   <= req_depth;
  end

  // elements of the next pass
  cone_token_t issue;
  logic [CONE_BOUND_W-1:0] upper_middle;
  logic [CONE_BOUND_W-1:0] lower_middle;
  logic [CONE_BOUND_W-1:0] issue_least;

  assign upper_middle = (token[0].state.upper_low + token[0].state.upper_high) >> 1;
  assign lower_middle = (token[0].state.lower_low + token[0].state.lower_high) >> 1;
  assign issue_least  = token[0].state.upper_low;

  always_comb begin
    issue = token[0];
    if (token[0].pass == CONE_PASS_W'(CONE_PASS_ENDS)) begin
      issue.element[0] = '0;
      issue.element[1] = CONE_ELEMENT_W'(last_element);
    end else if (token[0].pass < CONE_PASS_W'(CONE_PASS_PIVOT)) begin
      issue.element[0] = CONE_ELEMENT_W'(upper_middle);
      issue.element[1] = CONE_ELEMENT_W'(upper_middle + 1'b1);
    end else if (token[0].pass == CONE_PASS_W'(CONE_PASS_PIVOT)) begin
      issue.element[0] = CONE_ELEMENT_W'(issue_least);
      if (issue_least + 1'b1 < CONE_BOUND_W'(lane_elements)) begin
        issue.element[1] = CONE_ELEMENT_W'(issue_least + 1'b1);
      end else begin
        issue.element[1] = CONE_ELEMENT_W'(issue_least - 1'b1);
      end
    end else if (token[0].pass == CONE_PASS_W'(CONE_PASS_BELOW)) begin
      issue.element[0] = token[0].state.least - 1'b1;
      issue.element[1] = token[0].state.least - 1'b1;
    end else begin
      issue.element[0] = CONE_ELEMENT_W'(upper_middle);
      issue.element[1] = CONE_ELEMENT_W'(lower_middle);
    end
  end

  // token shift, which takes the place of an empty range after its test
  logic place_after;

  always_ff @(posedge clk) begin
    for (int i = 1; i < CONE_LOOP; i++) begin
      if (!rst_n) begin
        valid[i] <= 1'b0;
      end else begin
        valid[i] <= valid[i-1];
      end
    end
    token[1] <= issue;
    for (int i = 2; i < CONE_LOOP; i++) begin
      token[i] <= token[i-1];
    end
    if (token[AFTER_STAGE-1].pass == CONE_PASS_W'(CONE_PASS_PIVOT)) begin
      token[AFTER_STAGE].state.after <= place_after;
    end
  end

  // table reads
  pos_t table_x[CONE_READS];
  pos_t table_z[CONE_READS];
  logic signed [NORMAL_W-1:0] table_nx[CONE_READS];
  logic signed [NORMAL_W-1:0] table_nz[CONE_READS];

  for (genvar r = 0; r < CONE_READS; r++) begin : g_read
    assign element_re[r] = valid[1];
    assign element_raddr[r] = {probe, token[1].element[r]};

    always_ff @(posedge clk) begin
      table_x[r]  <= element_x[r];
      table_z[r]  <= element_z[r];
      table_nx[r] <= element_nx[r];
      table_nz[r] <= element_nz[r];
    end
  end

  // request terms: the sample points of the block start and of depth n, and
  // k^2 S2 with k = n - n0
  depth_t block_depth;
  logic [CONE_OFFSET_W-1:0] offset;
  logic signed [STEP_PRODUCT_W-1:0] block_x_product;
  logic signed [STEP_PRODUCT_W-1:0] block_z_product;
  logic signed [STEP_PRODUCT_W-1:0] point_x_product;
  logic signed [STEP_PRODUCT_W-1:0] point_z_product;
  logic signed [OFFSET_SQ_W-1:0] offset_square;
  logic signed [CURVE_PRODUCT_W-1:0] curve_product;
  logic [CONE_OFFSET_W-1:0] front_offset[FRONT_STAGES];

  assign offset = front_depth[CONE_OFFSET_W-1:0];
  assign block_depth = {front_depth[DEPTH_W-1:CONE_OFFSET_W], CONE_OFFSET_W'(0)};

  hbf_geom_mul #(
      .A_W(DEPTH_MUL_W),
      .B_W(DIR_W)
  ) u_block_x (
      .clk    (clk),
      .a      ($signed({1'b0, block_depth})),
      .b      (front_line[0].dir_x),
      .product(block_x_product)
  );

  hbf_geom_mul #(
      .A_W(DEPTH_MUL_W),
      .B_W(DIR_W)
  ) u_block_z (
      .clk    (clk),
      .a      ($signed({1'b0, block_depth})),
      .b      (front_line[0].dir_z),
      .product(block_z_product)
  );

  hbf_geom_mul #(
      .A_W(DEPTH_MUL_W),
      .B_W(DIR_W)
  ) u_point_x (
      .clk    (clk),
      .a      ($signed({1'b0, front_depth})),
      .b      (front_line[0].dir_x),
      .product(point_x_product)
  );

  hbf_geom_mul #(
      .A_W(DEPTH_MUL_W),
      .B_W(DIR_W)
  ) u_point_z (
      .clk    (clk),
      .a      ($signed({1'b0, front_depth})),
      .b      (front_line[0].dir_z),
      .product(point_z_product)
  );

  hbf_geom_mul #(
      .A_W(OFFSET_MUL_W),
      .B_W(OFFSET_MUL_W)
  ) u_offset_square (
      .clk    (clk),
      .a      ($signed({1'b0, offset})),
      .b      ($signed({1'b0, offset})),
      .product(offset_square)
  );

  hbf_geom_mul #(
      .A_W(OFFSET_SQ_W),
      .B_W(S2_W + 1)
  ) u_curve (
      .clk    (clk),
      .a      (offset_square),
      .b      ($signed({1'b0, front_line[2].s2})),
      .product(curve_product)
  );

  logic signed [COORD_W-1:0] front_point[4];
  logic signed [COORD_W-1:0] front_point_held[4];
  cone_context_t front_context;

  assign front_offset[0] = offset;

  always_ff @(posedge clk) begin
    for (int i = 1; i < FRONT_STAGES; i++) begin
      front_line[i]   <= front_line[i-1];
      front_offset[i] <= front_offset[i-1];
    end
    front_point[0] <= front_line[2].origin_x +
        COORD_W'((block_x_product + (1 <<< (STEP_SHIFT - 1))) >>> STEP_SHIFT);
    front_point[1] <= front_line[2].origin_z +
        COORD_W'((block_z_product + (1 <<< (STEP_SHIFT - 1))) >>> STEP_SHIFT);
    front_point[2] <= front_line[2].origin_x +
        COORD_W'((point_x_product + (1 <<< (STEP_SHIFT - 1))) >>> STEP_SHIFT);
    front_point[3] <= front_line[2].origin_z +
        COORD_W'((point_z_product + (1 <<< (STEP_SHIFT - 1))) >>> STEP_SHIFT);
    front_point_held <= front_point;
  end

  always_comb begin
    front_context.block_x = front_point_held[0];
    front_context.block_z = front_point_held[1];
    front_context.point_x = front_point_held[2];
    front_context.point_z = front_point_held[3];
    front_context.dir_x   = front_line[CONTEXT_STAGE].dir_x;
    front_context.dir_z   = front_line[CONTEXT_STAGE].dir_z;
    front_context.offset  = front_offset[CONTEXT_STAGE];
    front_context.curve   = CONE_CURVE_W'(curve_product);
  end

  // request terms of the later passes, one word per loop slot
  cone_context_t context_read;
  cone_context_t context_held;
  cone_context_t request;

  hbf_ram_1r1w #(
      .WORDS(CONE_LOOP),
      .WIDTH($bits(cone_context_t))
  ) u_context (
      .clk  (clk),
      .re   (valid[CONE_READ_LAT-1]),
      .raddr(token[CONE_READ_LAT-1].slot),
      .rdata(context_read),
      .we   (valid[CONTEXT_STAGE] && token[CONTEXT_STAGE].fresh),
      .waddr(token[CONTEXT_STAGE].slot),
      .wdata(front_context)
  );

  always_ff @(posedge clk) begin
    context_held <= context_read;
  end

  assign request = token[CONTEXT_STAGE].fresh ? front_context : context_held;

  // element tests
  logic signed [COORD_W-1:0] scaled_x[CONE_READS];
  logic signed [COORD_W-1:0] scaled_z[CONE_READS];

  hbf_ctl_span_cone_eval u_eval (
      .clk       (clk),
      .rst_n     (rst_n),
      .scale     (scale),
      .dir_cos   (dir_cos),
      .in_valid  (valid[CONE_READ_LAT]),
      .element_x (table_x),
      .element_z (table_z),
      .element_nx(table_nx),
      .element_nz(table_nz),
      .request   (request),
      .scaled_x  (scaled_x),
      .scaled_z  (scaled_z),
      .out_valid (eval_valid),
      .out_ok    (eval_ok),
      .out_less  (eval_less)
  );

  // place of an empty range, from the pivot pass that read m and m + 1, or m
  // and m - 1 at the last element. The sample point lies beside m towards
  // higher indices when it projects forward on the chord of the two, or on a
  // convex probe when X(m) x P has the sign of X(j) x X(j + 1) about the
  // centre of curvature.
  logic signed [COORD_W-1:0] place_point_x[2];
  logic signed [COORD_W-1:0] place_point_z[2];
  logic place_forward;
  logic signed [VEC_W-1:0] place_a[4];
  logic signed [VEC_W-1:0] place_b[4];
  logic signed [PLACE_W-1:0] place_product[4];
  logic signed [PLACE_W:0] place_along;
  logic signed [PLACE_W:0] place_order;

  assign place_forward = token[PLACE_STAGE].element[1] > token[PLACE_STAGE].element[0];

  always_ff @(posedge clk) begin
    place_point_x[0] <= request.point_x;
    place_point_z[0] <= request.point_z;
    place_point_x[1] <= place_point_x[0];
    place_point_z[1] <= place_point_z[0];
    if (kind == PROBE_CONVEX) begin
      place_a[0] <= VEC_W'(scaled_x[0]);
      place_b[0] <= VEC_W'(place_point_z[1]) - VEC_W'(center_z);
      place_a[1] <= VEC_W'(scaled_z[0]) - VEC_W'(center_z);
      place_b[1] <= -VEC_W'(place_point_x[1]);
    end else begin
      place_a[0] <= VEC_W'(place_point_x[1]) - VEC_W'(scaled_x[0]);
      place_b[0] <= VEC_W'(scaled_x[1]) - VEC_W'(scaled_x[0]);
      place_a[1] <= VEC_W'(place_point_z[1]) - VEC_W'(scaled_z[0]);
      place_b[1] <= VEC_W'(scaled_z[1]) - VEC_W'(scaled_z[0]);
    end
    place_a[2] <= VEC_W'(scaled_x[0]);
    place_b[2] <= VEC_W'(scaled_z[1]) - VEC_W'(center_z);
    place_a[3] <= VEC_W'(scaled_z[0]) - VEC_W'(center_z);
    place_b[3] <= -VEC_W'(scaled_x[1]);
  end

  for (genvar k = 0; k < 4; k++) begin : g_place_mul
    hbf_geom_mul #(
        .A_W(VEC_W),
        .B_W(VEC_W)
    ) u_mul (
        .clk    (clk),
        .a      (place_a[k]),
        .b      (place_b[k]),
        .product(place_product[k])
    );
  end

  // the chord and X(m) x X(m - 1) run backwards when the second read held
  // m - 1
  logic place_forward_held[4];
  logic place_ahead;
  logic place_rising;
  logic place_falling;

  always_ff @(posedge clk) begin
    place_forward_held[0] <= place_forward;
    for (int i = 1; i < 4; i++) begin
      place_forward_held[i] <= place_forward_held[i-1];
    end
    place_along <= (PLACE_W + 1)'(place_product[0]) + (PLACE_W + 1)'(place_product[1]);
    place_order <= (PLACE_W + 1)'(place_product[2]) + (PLACE_W + 1)'(place_product[3]);
  end

  assign place_ahead   = place_forward_held[3] ? place_along > 0 : place_along < 0;
  assign place_rising  = place_forward_held[3] ? place_order > 0 : place_order < 0;
  assign place_falling = place_forward_held[3] ? place_order < 0 : place_order > 0;

  always_comb begin
    if (kind == PROBE_CONVEX) begin
      place_after = (place_along > 0 && place_rising) || (place_along < 0 && place_falling);
    end else begin
      place_after = place_ahead;
    end
  end

  // range of a request after its last pass
  logic [CONE_BOUND_W-1:0] place;
  logic unused_bits;

  assign place = CONE_BOUND_W'(next.least) + CONE_BOUND_W'(next.after);
  assign unused_bits = ^{
    eval_valid, back.fresh, lower_middle[CONE_BOUND_W-1], curve_product[CURVE_PRODUCT_W-1:CONE_CURVE_W]
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dir_valid <= 1'b0;
    end else begin
      dir_valid <= valid[LAST] && back.pass == PASS_LAST;
    end
    dir_tag <= back.tag;
    if (lane_elements == '0) begin
      dir_low  <= '0;
      dir_high <= -CONE_INDEX_W'(1);
    end else if (next.found) begin
      dir_low  <= CONE_INDEX_W'(next.lower_high);
      dir_high <= CONE_INDEX_W'(next.upper_low);
    end else begin
      dir_low  <= CONE_INDEX_W'(place);
      dir_high <= CONE_INDEX_W'(place) - 1'b1;
    end
  end

endmodule
