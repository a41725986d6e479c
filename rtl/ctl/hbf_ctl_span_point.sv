module hbf_ctl_span_point
  import hbf_pkg::*;
  import hbf_geom_pkg::*;
  import hbf_ctl_span_pkg::*;
#(
    parameter  int unsigned SPAN_W         = 24,
    localparam int unsigned ELEMENT_ADDR_W = $clog2(PROBES * MAX_ELEMENTS)
) (
    input logic clk,
    input logic rst_n,

    // event constants, held for the whole walk of an entry
    input probe_kind_e kind,
    input tx_mode_e tx_mode,
    input logic [1:0] probe,
    input logic [7:0] elements,
    input logic [SCALE_W-1:0] scale,
    input logic [23:0] half_step,
    input logic signed [DIR_W-1:0] tx_sine,
    input logic signed [DIR_W-1:0] tx_cosine,
    input logic signed [COORD_W-1:0] source_x,
    input logic signed [COORD_W-1:0] source_z,
    input logic signed [COORD_W-1:0] origin_x,
    input logic signed [COORD_W-1:0] center_z,
    input logic signed [COORD_W-1:0] surface_z,
    input logic signed [15:0] delay_offset,

    // one line at one checkpoint, at most one every 4 cycles
    input logic job_valid,
    input logic job_base,
    input logic job_last,
    input depth_t job_depth,
    input line_const_t job_line,

    output logic element_re,
    output logic [ELEMENT_ADDR_W-1:0] element_raddr,
    input pos_t element_x,
    input pos_t element_z,

    output logic span_valid,
    output logic span_any,
    output logic signed [SPAN_W-1:0] span_value
);

  localparam int unsigned DEPTH_MUL_W = DEPTH_W + 1;
  localparam int unsigned CENTER_W = 42;
  localparam int unsigned AXIS_W = SPAN_AXIS_W;
  localparam int unsigned PRODUCT_W = 2 * AXIS_W;
  localparam int unsigned ROOT_IN = ROOT_IN_W;
  localparam int unsigned ITEMS = 4;

  // sample point steps of n * d in 2^-11, aperture in 2^-24 element with its
  // centre in 2^-16, scaled positions and plane projections in 2^-24
  localparam int unsigned POINT_STEP_SHIFT = 11;
  localparam int unsigned ELEMENT_FRAC_W = 24;
  localparam int unsigned HALF_ELEMENT_SHIFT = ELEMENT_FRAC_W - 1;
  localparam int unsigned SCALE_FRAC_W = 24;

  // line at one depth
  typedef struct packed {
    logic base;
    logic last;
    logic before_focal;
    logic signed [COORD_W-1:0] line_x;
    logic signed [COORD_W-1:0] line_z;
    logic signed [23:0] center0;
  } job_t;

  typedef struct packed {
    logic base;
    logic last;
    logic before_focal;
    logic empty;
    logic [6:0] end_low;
    logic [6:0] end_high;
    logic signed [POINT_W-1:0] point_x;
    logic signed [POINT_W-1:0] point_z;
  } point_t;

  // one square root operand or direct value
  typedef struct packed {
    span_item_e kind;
    logic last;
    logic before_focal;
    logic empty;
    logic signed [POINT_W-1:0] point_x;
    logic signed [POINT_W-1:0] point_z;
  } item_t;

  // depth products
  logic valid_j1;
  logic valid_j2;
  job_t job_j1;
  job_t job_j2;
  logic signed [DEPTH_MUL_W+DIR_W-1:0] product_x;
  logic signed [DEPTH_MUL_W+DIR_W-1:0] product_z;
  logic signed [DEPTH_MUL_W+24-1:0] product_center;
  logic signed [DEPTH_MUL_W+25-1:0] product_half;

  hbf_geom_mul #(
      .A_W(DEPTH_MUL_W),
      .B_W(DIR_W)
  ) u_mul_x (
      .clk    (clk),
      .a      ({1'b0, job_depth}),
      .b      (job_line.dir_x),
      .product(product_x)
  );

  hbf_geom_mul #(
      .A_W(DEPTH_MUL_W),
      .B_W(DIR_W)
  ) u_mul_z (
      .clk    (clk),
      .a      ({1'b0, job_depth}),
      .b      (job_line.dir_z),
      .product(product_z)
  );

  hbf_geom_mul #(
      .A_W(DEPTH_MUL_W),
      .B_W(24)
  ) u_mul_center (
      .clk    (clk),
      .a      ({1'b0, job_depth}),
      .b      (job_line.ap_center_step),
      .product(product_center)
  );

  hbf_geom_mul #(
      .A_W(DEPTH_MUL_W),
      .B_W(25)
  ) u_mul_half (
      .clk    (clk),
      .a      ({1'b0, job_depth}),
      .b      ({1'b0, half_step}),
      .product(product_half)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_j1 <= 1'b0;
      valid_j2 <= 1'b0;
    end else begin
      valid_j1 <= job_valid;
      valid_j2 <= valid_j1;
    end
    job_j1.base <= job_base;
    job_j1.last <= job_last;
    job_j1.before_focal <= (tx_mode == TX_FOCUSED) && (job_depth < job_line.focal_sample);
    job_j1.line_x <= job_line.origin_x;
    job_j1.line_z <= job_line.origin_z;
    job_j1.center0 <= job_line.ap_center0;
    job_j2 <= job_j1;
  end

  // sample point and aperture
  logic valid_j3;
  job_t job_j3;
  logic signed [POINT_W-1:0] point_x_j3;
  logic signed [POINT_W-1:0] point_z_j3;
  logic signed [CENTER_W-1:0] center_j3;
  logic signed [CENTER_W-1:0] half_j3;
  logic signed [CENTER_W-1:0] half_limit;
  logic signed [CENTER_W-1:0] half_raw;
  logic signed [CENTER_W-1:0] half_min;
  logic signed [CENTER_W-1:0] half_clamped;

  assign half_limit = CENTER_W'(elements) <<< HALF_ELEMENT_SHIFT;
  assign half_raw = CENTER_W'(product_half);
  assign half_min = CENTER_W'(1) <<< HALF_ELEMENT_SHIFT;

  always_comb begin
    half_clamped = (half_raw > half_limit) ? half_limit : half_raw;
    if (half_clamped < half_min) half_clamped = half_min;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_j3 <= 1'b0;
    end else begin
      valid_j3 <= valid_j2;
    end
    job_j3 <= job_j2;
    point_x_j3 <= POINT_W'(job_j2.line_x) +
        POINT_W'((product_x + (1 <<< (POINT_STEP_SHIFT - 1))) >>> POINT_STEP_SHIFT);
    point_z_j3 <= POINT_W'(job_j2.line_z) +
        POINT_W'((product_z + (1 <<< (POINT_STEP_SHIFT - 1))) >>> POINT_STEP_SHIFT);
    center_j3 <= (CENTER_W'(job_j2.center0) <<< (ELEMENT_FRAC_W - CENTER_FRAC_W)) +
        CENTER_W'(product_center);
    half_j3 <= half_clamped;
  end

  // aperture edges
  logic valid_e;
  job_t job_e;
  logic signed [POINT_W-1:0] point_x_e;
  logic signed [POINT_W-1:0] point_z_e;
  logic signed [CENTER_W-1:0] edge_low_e;
  logic signed [CENTER_W-1:0] edge_high_e;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_e <= 1'b0;
    end else begin
      valid_e <= valid_j3;
    end
    job_e <= job_j3;
    point_x_e <= point_x_j3;
    point_z_e <= point_z_j3;
    edge_low_e <= half_j3 - center_j3;
    edge_high_e <= center_j3 + half_j3;
  end

  logic signed [END_W-1:0] low_raw;
  logic signed [END_W-1:0] high_raw;
  logic signed [END_W-1:0] end_low;
  logic signed [END_W-1:0] end_high;
  logic signed [END_W-1:0] last_element;

  assign low_raw = -END_W'(edge_low_e >>> ELEMENT_FRAC_W);
  assign high_raw = END_W'(edge_high_e >>> ELEMENT_FRAC_W);
  assign last_element = END_W'({1'b0, elements}) - END_W'(1);
  assign end_low = (low_raw < 0) ? '0 : low_raw;
  assign end_high = (high_raw > last_element) ? last_element : high_raw;

  logic unused_line;

  assign unused_line = ^{job_line.s2, job_e.line_x, job_e.line_z, job_e.center0};

  logic   valid_j4;
  point_t point_j4;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_j4 <= 1'b0;
    end else begin
      valid_j4 <= valid_e;
    end
    if (valid_e) begin
      point_j4.base <= job_e.base;
      point_j4.last <= job_e.last;
      point_j4.before_focal <= job_e.before_focal;
      point_j4.empty <= (end_low > end_high);
      point_j4.end_low <= end_low[6:0];
      point_j4.end_high <= end_high[6:0];
      point_j4.point_x <= point_x_e;
      point_j4.point_z <= point_z_e;
    end
  end

  // four items per line, one per cycle
  logic [1:0] phase;
  logic phase_active;
  logic item_valid;
  span_item_e item_kind;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
      phase_active <= 1'b0;
    end else if (valid_j4 && !point_j4.base) begin
      phase <= 2'd1;
      phase_active <= 1'b1;
    end else if (phase_active) begin
      phase <= phase + 1'b1;
      phase_active <= (phase != 2'(ITEMS - 1));
    end
  end

  always_comb begin
    item_valid = valid_j4 || phase_active;
    if (valid_j4) begin
      item_kind = point_j4.base ? POINT_BASE : POINT_END_LOW;
    end else begin
      item_kind = span_item_e'({1'b0, phase});
    end
  end

  assign element_re = item_valid && (item_kind == POINT_END_LOW || item_kind == POINT_END_HIGH);
  assign element_raddr = {probe, (item_kind == POINT_END_LOW) ? point_j4.end_low : point_j4.end_high};

  // element scaling, or the plane-wave projection
  logic valid_x1;
  logic valid_x2;
  logic valid_x3;
  item_t item_x1;
  item_t item_x2;
  item_t item_x3;
  logic plane_x1;
  logic signed [AXIS_W-1:0] mul_a[2];
  logic signed [AXIS_W-1:0] mul_b[2];
  logic signed [PRODUCT_W-1:0] mul_product[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_x1 <= 1'b0;
      valid_x2 <= 1'b0;
      valid_x3 <= 1'b0;
    end else begin
      valid_x1 <= item_valid;
      valid_x2 <= valid_x1;
      valid_x3 <= valid_x2;
    end
    item_x1.kind <= item_kind;
    item_x1.last <= point_j4.last;
    item_x1.before_focal <= point_j4.before_focal;
    item_x1.empty <= point_j4.empty;
    item_x1.point_x <= point_j4.point_x;
    item_x1.point_z <= point_j4.point_z;
    item_x2 <= item_x1;
    item_x3 <= item_x2;
  end

  assign plane_x1 = (item_x1.kind == POINT_TRANSMIT) && (tx_mode == TX_PLANE);

  always_comb begin
    if (plane_x1) begin
      mul_a[0] = AXIS_W'(item_x1.point_x) - AXIS_W'(origin_x);
      mul_b[0] = AXIS_W'(tx_sine);
      mul_a[1] = AXIS_W'(item_x1.point_z);
      mul_b[1] = AXIS_W'(tx_cosine);
    end else begin
      mul_a[0] = AXIS_W'(element_x);
      mul_b[0] = AXIS_W'({1'b0, scale});
      mul_a[1] = AXIS_W'(element_z);
      mul_b[1] = AXIS_W'({1'b0, scale});
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_scale_mul
    hbf_geom_mul #(
        .A_W(AXIS_W),
        .B_W(AXIS_W)
    ) u_mul (
        .clk    (clk),
        .a      (mul_a[k]),
        .b      (mul_b[k]),
        .product(mul_product[k])
    );
  end

  // scaled element position or plane-wave distance
  logic valid_s;
  item_t item_s;
  logic signed [AXIS_W-1:0] element_x_scaled;
  logic signed [AXIS_W-1:0] element_z_scaled;
  logic signed [AXIS_W-1:0] plane_distance;
  logic signed [POINT_W-1:0] near_linear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_s <= 1'b0;
    end else begin
      valid_s <= valid_x3;
    end
    item_s <= item_x3;
    element_x_scaled <= AXIS_W'((mul_product[0] + (1 <<< (SCALE_FRAC_W - 1))) >>> SCALE_FRAC_W);
    element_z_scaled <= AXIS_W'((mul_product[1] + (1 <<< (SCALE_FRAC_W - 1))) >>> SCALE_FRAC_W);
    plane_distance <= AXIS_W'((mul_product[0] + mul_product[1] + (1 <<< (SCALE_FRAC_W - 1))) >>>
                              SCALE_FRAC_W);
    near_linear <= item_x3.point_z - POINT_W'(surface_z);
  end

  // aperture ends along x, for the near distance of a linear or phased line
  logic signed [AXIS_W-1:0] end_low_x;
  logic signed [AXIS_W-1:0] end_high_x;
  logic above_aperture;

  always_ff @(posedge clk) begin
    if (item_s.kind == POINT_END_LOW) end_low_x <= element_x_scaled;
    if (item_s.kind == POINT_END_HIGH) end_high_x <= element_x_scaled;
  end

  assign above_aperture = ((end_low_x <= AXIS_W'(item_s.point_x)) &&
                           (AXIS_W'(item_s.point_x) <= end_high_x)) ||
      ((end_high_x <= AXIS_W'(item_s.point_x)) && (AXIS_W'(item_s.point_x) <= end_low_x));

  // coordinate differences
  logic valid_x4;
  span_tag_t tag_x4;
  logic signed [AXIS_W-1:0] axis_u;
  logic signed [AXIS_W-1:0] axis_v;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_x4 <= 1'b0;
    end else begin
      valid_x4 <= valid_s;
    end
    tag_x4.kind <= item_s.kind;
    tag_x4.last <= item_s.last;
    tag_x4.before_focal <= item_s.before_focal;
    tag_x4.empty <= item_s.empty;
    tag_x4.direct <= 1'b0;
    tag_x4.value <= '0;
    axis_u <= '0;
    axis_v <= '0;
    case (item_s.kind)
      POINT_END_LOW, POINT_END_HIGH: begin
        axis_u <= AXIS_W'(item_s.point_x) - AXIS_W'(element_x_scaled);
        axis_v <= AXIS_W'(item_s.point_z) - AXIS_W'(element_z_scaled);
      end
      POINT_NEAR: begin
        if (kind == PROBE_CONVEX) begin
          axis_u <= AXIS_W'(item_s.point_x);
          axis_v <= AXIS_W'(item_s.point_z) - AXIS_W'(center_z);
        end else if (above_aperture) begin
          tag_x4.direct <= 1'b1;
          tag_x4.value  <= (near_linear < 0) ? '0 : AXIS_W'(near_linear);
        end else begin
          // beside the aperture the nearer end is the smallest distance
          tag_x4.direct <= 1'b1;
          tag_x4.value  <= {1'b0, {(AXIS_W - 1) {1'b1}}};
        end
      end
      POINT_TRANSMIT: begin
        if (tx_mode == TX_PLANE) begin
          tag_x4.direct <= 1'b1;
          tag_x4.value  <= AXIS_W'(plane_distance);
        end else begin
          axis_u <= AXIS_W'(item_s.point_x) - AXIS_W'(source_x);
          axis_v <= AXIS_W'(item_s.point_z) - AXIS_W'(source_z);
        end
      end
      default: begin
        axis_u <= AXIS_W'(source_x) - AXIS_W'(origin_x);
        axis_v <= AXIS_W'(source_z);
      end
    endcase
  end

  // squared distance
  logic signed [PRODUCT_W-1:0] square_u;
  logic signed [PRODUCT_W-1:0] square_v;
  logic valid_x5;
  logic valid_x6;
  logic valid_x7;
  span_tag_t tag_x5;
  span_tag_t tag_x6;
  span_tag_t tag_x7;
  logic [PRODUCT_W:0] square_sum;
  logic [ROOT_IN-1:0] operand_x7;

  hbf_geom_mul #(
      .A_W(AXIS_W),
      .B_W(AXIS_W)
  ) u_square_u (
      .clk    (clk),
      .a      (axis_u),
      .b      (axis_u),
      .product(square_u)
  );

  hbf_geom_mul #(
      .A_W(AXIS_W),
      .B_W(AXIS_W)
  ) u_square_v (
      .clk    (clk),
      .a      (axis_v),
      .b      (axis_v),
      .product(square_v)
  );

  // squares are never negative, and an operand past the root range saturates
  assign square_sum = (PRODUCT_W + 1)'(unsigned'(square_u)) + (PRODUCT_W + 1)'(unsigned'(square_v));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_x5 <= 1'b0;
      valid_x6 <= 1'b0;
      valid_x7 <= 1'b0;
    end else begin
      valid_x5 <= valid_x4;
      valid_x6 <= valid_x5;
      valid_x7 <= valid_x6;
    end
    tag_x5 <= tag_x4;
    tag_x6 <= tag_x5;
    tag_x7 <= tag_x6;
    if (square_sum[PRODUCT_W:ROOT_IN] != '0) begin
      operand_x7 <= '1;
    end else begin
      operand_x7 <= square_sum[ROOT_IN-1:0];
    end
  end

  hbf_ctl_span_rows #(
      .SPAN_W(SPAN_W)
  ) u_rows (
      .clk         (clk),
      .rst_n       (rst_n),
      .tx_mode     (tx_mode),
      .center_z    (center_z),
      .delay_offset(delay_offset),
      .in_valid    (valid_x7),
      .operand     (operand_x7),
      .in_tag      (tag_x7),
      .span_valid  (span_valid),
      .span_any    (span_any),
      .span_value  (span_value)
  );

endmodule
