module hbf_ctl_span_station
  import hbf_pkg::*;
  import hbf_geom_pkg::*;
  import hbf_ctl_span_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // event constants, held for the walk of an entry
    input tx_mode_e tx_mode,
    input logic [ELEMENT_COUNT_W-1:0] elements,
    input logic [HALF_STEP_W-1:0] half_step,
    input logic signed [DIR_W-1:0] tx_sine,
    input logic signed [DIR_W-1:0] tx_cosine,
    input logic signed [COORD_W-1:0] source_x,
    input logic signed [COORD_W-1:0] source_z,
    input logic signed [COORD_W-1:0] origin_x,
    input logic signed [COORD_W-1:0] center_z,

    // transmit base of the entry, once before its stations
    input logic base_start,

    // one line at one depth, at most one every other cycle
    input logic req_valid,
    output logic req_ready,
    input line_const_t req_line,
    input depth_t req_depth,
    input logic [LINE_W-1:0] req_tag,

    // shared square root
    output logic root_valid,
    output logic [ROOT_IN_W-1:0] root_operand,
    output root_tag_t root_tag,
    input logic result_valid,
    input logic [ROOT_W-1:0] result_root,
    input root_tag_t result_tag,

    output logic station_valid,
    output station_t station
);

  localparam int unsigned DEPTH_MUL_W = DEPTH_W + 1;
  localparam int unsigned CENTER_W = 42;
  localparam int unsigned AXIS_W = SPAN_AXIS_W;
  localparam int unsigned PRODUCT_W = 2 * AXIS_W;
  localparam int unsigned PENDING = 16;
  localparam int unsigned ELEMENT_FRAC_W = APERTURE_STEP_FRAC_W;
  localparam int unsigned HALF_ELEMENT_SHIFT = ELEMENT_FRAC_W - 1;
  localparam int unsigned CENTER_SHIFT = ELEMENT_FRAC_W - CENTER_FRAC_W;

  // plane-wave projection in 2^-24 u before its rounding to 2^-10 u
  localparam int unsigned PLANE_ROUND_SHIFT = 24;

  typedef struct packed {
    logic [LINE_W-1:0] line;
    logic before_focal;
    logic signed [POINT_W-1:0] point_x;
    logic signed [POINT_W-1:0] point_z;
    logic signed [AXIS_W-1:0] plane;
    logic signed [END_W-1:0] aperture_low;
    logic signed [END_W-1:0] aperture_high;
  } partial_t;

  // one request every other cycle, for the two roots of a station
  logic taken;

  assign req_ready = !taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= 1'b0;
    end else begin
      taken <= req_valid && req_ready;
    end
  end

  // depth products
  logic valid_m1;
  logic valid_m2;
  logic [LINE_W-1:0] line_m1;
  logic [LINE_W-1:0] line_m2;
  logic before_m1;
  logic before_m2;
  logic signed [COORD_W-1:0] origin_x_m1;
  logic signed [COORD_W-1:0] origin_z_m1;
  logic signed [COORD_W-1:0] origin_x_m2;
  logic signed [COORD_W-1:0] origin_z_m2;
  logic signed [23:0] center0_m1;
  logic signed [23:0] center0_m2;
  logic signed [DEPTH_MUL_W+DIR_W-1:0] product_x;
  logic signed [DEPTH_MUL_W+DIR_W-1:0] product_z;
  logic signed [DEPTH_MUL_W+24-1:0] product_center;
  logic signed [DEPTH_MUL_W+25-1:0] product_half;

  hbf_geom_mul #(
      .A_W(DEPTH_MUL_W),
      .B_W(DIR_W)
  ) u_mul_x (
      .clk    (clk),
      .a      ({1'b0, req_depth}),
      .b      (req_line.dir_x),
      .product(product_x)
  );

  hbf_geom_mul #(
      .A_W(DEPTH_MUL_W),
      .B_W(DIR_W)
  ) u_mul_z (
      .clk    (clk),
      .a      ({1'b0, req_depth}),
      .b      (req_line.dir_z),
      .product(product_z)
  );

  hbf_geom_mul #(
      .A_W(DEPTH_MUL_W),
      .B_W(24)
  ) u_mul_center (
      .clk    (clk),
      .a      ({1'b0, req_depth}),
      .b      (req_line.ap_center_step),
      .product(product_center)
  );

  hbf_geom_mul #(
      .A_W(DEPTH_MUL_W),
      .B_W(25)
  ) u_mul_half (
      .clk    (clk),
      .a      ({1'b0, req_depth}),
      .b      ({1'b0, half_step}),
      .product(product_half)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_m1 <= 1'b0;
      valid_m2 <= 1'b0;
    end else begin
      valid_m1 <= req_valid && req_ready;
      valid_m2 <= valid_m1;
    end
    line_m1 <= req_tag;
    before_m1 <= req_depth < req_line.focal_sample;
    origin_x_m1 <= req_line.origin_x;
    origin_z_m1 <= req_line.origin_z;
    center0_m1 <= req_line.ap_center0;
    line_m2 <= line_m1;
    before_m2 <= before_m1;
    origin_x_m2 <= origin_x_m1;
    origin_z_m2 <= origin_z_m1;
    center0_m2 <= center0_m1;
  end

  // sample point and aperture
  logic valid_p;
  logic [LINE_W-1:0] line_p;
  logic before_p;
  logic signed [POINT_W-1:0] point_x_p;
  logic signed [POINT_W-1:0] point_z_p;
  logic signed [CENTER_W-1:0] center_p;
  logic signed [CENTER_W-1:0] half_p;
  logic signed [CENTER_W-1:0] half_limit;
  logic signed [CENTER_W-1:0] half_raw;
  logic signed [CENTER_W-1:0] half_min;
  logic signed [CENTER_W-1:0] half_clamped;

  assign half_limit = CENTER_W'(elements) <<< HALF_ELEMENT_SHIFT;
  assign half_raw   = CENTER_W'(product_half);
  assign half_min   = CENTER_W'(1) <<< HALF_ELEMENT_SHIFT;

  always_comb begin
    half_clamped = (half_raw > half_limit) ? half_limit : half_raw;
    if (half_clamped < half_min) half_clamped = half_min;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_p <= 1'b0;
    end else begin
      valid_p <= valid_m2;
    end
    line_p <= line_m2;
    before_p <= before_m2;
    point_x_p <= POINT_W'(origin_x_m2) +
        POINT_W'((product_x + (1 <<< (STEP_SHIFT - 1))) >>> STEP_SHIFT);
    point_z_p <= POINT_W'(origin_z_m2) +
        POINT_W'((product_z + (1 <<< (STEP_SHIFT - 1))) >>> STEP_SHIFT);
    center_p <= (CENTER_W'(center0_m2) <<< CENTER_SHIFT) + CENTER_W'(product_center);
    half_p <= half_clamped;
  end

  // aperture ends and the differences of both roots
  logic valid_d;
  partial_t partial_d;
  logic signed [AXIS_W-1:0] source_u;
  logic signed [AXIS_W-1:0] source_v;
  logic signed [AXIS_W-1:0] radial_u;
  logic signed [AXIS_W-1:0] radial_v;
  logic signed [AXIS_W-1:0] plane_u;
  logic signed [CENTER_W-1:0] edge_low;
  logic signed [CENTER_W-1:0] edge_high;

  assign edge_low  = half_p - center_p;
  assign edge_high = center_p + half_p;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_d <= 1'b0;
    end else begin
      valid_d <= valid_p;
    end
    partial_d.line <= line_p;
    partial_d.before_focal <= before_p;
    partial_d.point_x <= point_x_p;
    partial_d.point_z <= point_z_p;
    partial_d.plane <= '0;
    partial_d.aperture_low <= -END_W'(signed'(edge_low[CENTER_W-1:ELEMENT_FRAC_W]));
    partial_d.aperture_high <= END_W'(signed'(edge_high[CENTER_W-1:ELEMENT_FRAC_W]));
    source_u <= AXIS_W'(point_x_p) - AXIS_W'(source_x);
    source_v <= AXIS_W'(point_z_p) - AXIS_W'(source_z);
    radial_u <= AXIS_W'(point_x_p);
    radial_v <= AXIS_W'(point_z_p) - AXIS_W'(center_z);
    plane_u <= AXIS_W'(point_x_p) - AXIS_W'(origin_x);
  end

  // squares, and the plane-wave projection beside them
  logic signed [PRODUCT_W-1:0] square[4];
  logic signed [PRODUCT_W-1:0] plane_product[2];
  logic signed [AXIS_W-1:0] square_in[4];
  logic signed [AXIS_W-1:0] plane_in[2];
  logic signed [AXIS_W-1:0] plane_weight[2];

  assign square_in[0] = source_u;
  assign square_in[1] = source_v;
  assign square_in[2] = radial_u;
  assign square_in[3] = radial_v;
  assign plane_in[0] = plane_u;
  assign plane_in[1] = AXIS_W'(partial_d.point_z);
  assign plane_weight[0] = AXIS_W'(tx_sine);
  assign plane_weight[1] = AXIS_W'(tx_cosine);

  for (genvar k = 0; k < 4; k++) begin : g_square
    hbf_geom_mul #(
        .A_W(AXIS_W),
        .B_W(AXIS_W)
    ) u_mul (
        .clk    (clk),
        .a      (square_in[k]),
        .b      (square_in[k]),
        .product(square[k])
    );
  end

  for (genvar k = 0; k < 2; k++) begin : g_plane
    hbf_geom_mul #(
        .A_W(AXIS_W),
        .B_W(AXIS_W)
    ) u_mul (
        .clk    (clk),
        .a      (plane_in[k]),
        .b      (plane_weight[k]),
        .product(plane_product[k])
    );
  end

  logic valid_s1;
  logic valid_s2;
  partial_t partial_s1;
  partial_t partial_s2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= valid_d;
      valid_s2 <= valid_s1;
    end
    partial_s1 <= partial_d;
    partial_s2 <= partial_s1;
  end

  // root operands: source now, radial in the next cycle; an operand past the
  // root range saturates
  logic [PRODUCT_W:0] source_sum;
  logic [PRODUCT_W:0] radial_sum;
  logic [ROOT_IN_W-1:0] source_operand;
  logic [ROOT_IN_W-1:0] radial_operand;
  logic [ROOT_IN_W-1:0] radial_hold;
  logic radial_due;
  logic [LINE_W-1:0] radial_line;
  logic signed [AXIS_W-1:0] plane_distance;
  logic signed [2*AXIS_W:0] plane_sum;

  assign source_sum = (PRODUCT_W + 1)'(unsigned'(square[0])) + (PRODUCT_W + 1)'(unsigned'(square[1]));
  assign radial_sum = (PRODUCT_W + 1)'(unsigned'(square[2])) + (PRODUCT_W + 1)'(unsigned'(square[3]));
  assign source_operand = (source_sum[PRODUCT_W:ROOT_IN_W] != '0) ? '1 : source_sum[ROOT_IN_W-1:0];
  assign radial_operand = (radial_sum[PRODUCT_W:ROOT_IN_W] != '0) ? '1 : radial_sum[ROOT_IN_W-1:0];
  assign plane_sum = (2 * AXIS_W + 1)'(plane_product[0]) + (2 * AXIS_W + 1)'(plane_product[1]) +
      (2 * AXIS_W + 1)'(1 <<< (PLANE_ROUND_SHIFT - 1));
  assign plane_distance = AXIS_W'(plane_sum >>> PLANE_ROUND_SHIFT);

  // transmit base, (Sx - Tx)^2 + Sz^2
  logic base_m1;
  logic base_s1;
  logic base_s2;
  logic signed [AXIS_W-1:0] base_u;
  logic signed [AXIS_W-1:0] base_v;
  logic signed [PRODUCT_W-1:0] base_square[2];
  logic [PRODUCT_W:0] base_sum;
  logic [ROOT_IN_W-1:0] base_operand;
  logic signed [AXIS_W-1:0] base_in[2];

  assign base_in[0] = base_u;
  assign base_in[1] = base_v;

  for (genvar k = 0; k < 2; k++) begin : g_base
    hbf_geom_mul #(
        .A_W(AXIS_W),
        .B_W(AXIS_W)
    ) u_mul (
        .clk    (clk),
        .a      (base_in[k]),
        .b      (base_in[k]),
        .product(base_square[k])
    );
  end

  assign base_sum = (PRODUCT_W + 1)'(unsigned'(base_square[0])) +
      (PRODUCT_W + 1)'(unsigned'(base_square[1]));
  assign base_operand = (base_sum[PRODUCT_W:ROOT_IN_W] != '0) ? '1 : base_sum[ROOT_IN_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_m1 <= 1'b0;
      base_s1 <= 1'b0;
      base_s2 <= 1'b0;
    end else begin
      base_m1 <= base_start;
      base_s1 <= base_m1;
      base_s2 <= base_s1;
    end
    if (base_start) begin
      base_u <= AXIS_W'(source_x) - AXIS_W'(origin_x);
      base_v <= AXIS_W'(source_z);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      radial_due <= 1'b0;
    end else begin
      radial_due <= valid_s2;
    end
    radial_hold <= radial_operand;
    radial_line <= partial_s2.line;
  end

  // the base is started apart from the stations, so it never meets them
  always_comb begin
    root_valid = valid_s2 || radial_due || base_s2;
    root_operand = source_operand;
    root_tag.kind = ROOT_SOURCE;
    root_tag.line = partial_s2.line;
    if (radial_due) begin
      root_operand  = radial_hold;
      root_tag.kind = ROOT_RADIAL;
      root_tag.line = radial_line;
    end else if (base_s2) begin
      root_operand  = base_operand;
      root_tag.kind = ROOT_BASE;
      root_tag.line = '0;
    end
  end

  // stations wait here for their roots
  partial_t pending_in;
  partial_t pending_head;
  logic [$clog2(PENDING):0] pending_count;
  logic [$bits(partial_t)-1:0] pending_bits;
  logic pending_pop;

  always_comb begin
    pending_in = partial_s2;
    pending_in.plane = plane_distance;
  end

  hbf_fifo #(
      .DEPTH(PENDING),
      .WIDTH($bits(partial_t))
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (valid_s2),
      .push_data(pending_in),
      .pop      (pending_pop),
      .count    (pending_count),
      .head     (pending_bits)
  );

  assign pending_head = partial_t'(pending_bits);
  assign pending_pop  = result_valid && result_tag.kind == ROOT_RADIAL;

  // transmit term and the station
  logic signed [AXIS_W-1:0] base;
  logic signed [AXIS_W-1:0] source_root;
  logic [ROOT_W-1:0] source_raw;
  logic signed [AXIS_W-1:0] transmit;
  logic before_focal;
  logic unused_pending;

  assign source_root = AXIS_W'({1'b0, source_raw});
  assign unused_pending = ^{
    pending_count,
    result_tag.line,
    req_line.s2,
    edge_low[ELEMENT_FRAC_W-1:0],
    edge_high[ELEMENT_FRAC_W-1:0]
  };

  always_ff @(posedge clk) begin
    if (result_valid && result_tag.kind == ROOT_BASE) begin
      base <= AXIS_W'({1'b0, result_root});
    end
    if (result_valid && result_tag.kind == ROOT_SOURCE) begin
      source_raw <= result_root;
    end
  end

  assign before_focal = pending_head.before_focal;

  always_comb begin
    case (tx_mode)
      TX_PLANE: transmit = pending_head.plane;
      TX_DIVERGING: transmit = source_root - base;
      default: transmit = before_focal ? base - source_root : base + source_root;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      station_valid <= 1'b0;
    end else begin
      station_valid <= pending_pop;
    end
    if (pending_pop) begin
      station.line <= pending_head.line;
      station.point_x <= pending_head.point_x;
      station.point_z <= pending_head.point_z;
      station.transmit <= transmit;
      station.source <= source_raw;
      station.radial <= AXIS_W'({1'b0, result_root}) + AXIS_W'(center_z);
      station.aperture_low <= pending_head.aperture_low;
      station.aperture_high <= pending_head.aperture_high;
    end
  end

endmodule
