module hbf_ctl_span_sets
  import hbf_pkg::*;
  import hbf_geom_pkg::*;
  import hbf_ctl_span_pkg::*;
  import hbf_ctl_span_cone_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // event constants, held for the walk of an entry
    input probe_kind_e kind,
    input tx_mode_e tx_mode,
    input logic [ELEMENT_COUNT_W-1:0] lane_elements,
    input logic signed [COORD_W-1:0] source_x,
    input logic signed [COORD_W-1:0] source_z,
    input logic signed [COORD_W-1:0] center_z,
    input logic signed [COORD_W-1:0] surface_z,

    // one line over one interval, one per cycle
    input logic req_valid,
    input station_t req_first,
    input station_t req_last,
    input logic signed [CONE_INDEX_W-1:0] req_cone_low[2],
    input logic signed [CONE_INDEX_W-1:0] req_cone_high[2],
    input depth_t req_span,
    input logic req_before_focal,
    input logic signed [DIR_W-1:0] req_dir_x,
    input logic signed [DIR_W-1:0] req_dir_z,
    input logic [SPEED_W-1:0] req_speed2,
    input logic [SPEED_ROOT_W-1:0] req_speed_root,

    output logic set_valid,
    output interval_set_t set
);

  localparam int unsigned AXIS_W = SPAN_AXIS_W;
  localparam int unsigned ALONG_W = AXIS_W + DIR_W + 1;
  localparam int unsigned HEIGHT_W = DEPTH_SPAN_W;
  localparam int unsigned NEED_W = 2 * HEIGHT_W + SPEED_W;
  localparam int unsigned CAP_W = SAG_W - 1;
  localparam int unsigned DISTANCE_W = AXIS_W + 3;
  localparam int unsigned LENGTH_W = $clog2(NEED_W + 1) + 1;

  // a distance over a sag, both below the chord bound of 8 x
  localparam int unsigned REACH_SHIFT = 3;

  typedef struct packed {
    logic signed [END_W-1:0] counted_low;
    logic signed [END_W-1:0] counted_high;
    logic signed [END_W-1:0] weighted_low;
    logic signed [END_W-1:0] weighted_high;
    logic counted;
    logic weighted;
    logic [1:0] on_array;
  } sets_t;

  // counted and weighted sets
  logic signed [END_W-1:0] last_element;
  logic signed [END_W-1:0] counted_low;
  logic signed [END_W-1:0] counted_high;
  logic signed [END_W-1:0] cone_low;
  logic signed [END_W-1:0] cone_high;
  logic signed [END_W-1:0] guard_low;
  logic signed [END_W-1:0] guard_high;
  logic cone_any;
  sets_t sets_in;

  assign last_element = END_W'({1'b0, lane_elements}) - END_W'(1);

  always_comb begin
    counted_low = (req_first.aperture_low < req_last.aperture_low) ? req_first.aperture_low :
        req_last.aperture_low;
    counted_high = (req_first.aperture_high > req_last.aperture_high) ? req_first.aperture_high :
        req_last.aperture_high;
    if (counted_low < 0) counted_low = '0;
    if (counted_high > last_element) counted_high = last_element;

    cone_low = (req_cone_low[0] < req_cone_low[1]) ? END_W'(req_cone_low[0]) :
        END_W'(req_cone_low[1]);
    cone_high = (req_cone_high[0] > req_cone_high[1]) ? END_W'(req_cone_high[0]) :
        END_W'(req_cone_high[1]);
    cone_any = cone_low <= cone_high;
    guard_low = cone_any ? cone_low - END_W'(1) : cone_low;
    guard_high = cone_any ? cone_high + END_W'(1) : cone_high;

    sets_in.counted_low = counted_low;
    sets_in.counted_high = counted_high;
    sets_in.weighted_low = (guard_low > counted_low) ? guard_low : counted_low;
    sets_in.weighted_high = (guard_high < counted_high) ? guard_high : counted_high;
    sets_in.counted = counted_low <= counted_high;
    sets_in.weighted = (counted_low <= counted_high) && (sets_in.weighted_low <= sets_in.weighted_high);
    sets_in.on_array[0] = (req_first.aperture_high >= 0) && (req_first.aperture_low <= last_element);
    sets_in.on_array[1] = (req_last.aperture_high >= 0) && (req_last.aperture_low <= last_element);
  end

  // the sample point against the centre of the circle and the source
  logic signed [AXIS_W-1:0] along_in[8];
  logic signed [AXIS_W-1:0] along_operand[8];
  logic signed [DIR_W-1:0] dir_operand[2];
  logic signed [AXIS_W+DIR_W-1:0] along_product[8];

  always_comb begin
    along_in[0] = AXIS_W'(req_first.point_x);
    along_in[1] = AXIS_W'(req_first.point_z) - AXIS_W'(center_z);
    along_in[2] = AXIS_W'(req_last.point_x);
    along_in[3] = AXIS_W'(req_last.point_z) - AXIS_W'(center_z);
    along_in[4] = AXIS_W'(req_first.point_x) - AXIS_W'(source_x);
    along_in[5] = AXIS_W'(req_first.point_z) - AXIS_W'(source_z);
    along_in[6] = AXIS_W'(req_last.point_x) - AXIS_W'(source_x);
    along_in[7] = AXIS_W'(req_last.point_z) - AXIS_W'(source_z);
  end

  // Every multiplier operand is taken from a register, because the request
  // fields reach this unit through selects and subtracts.
  logic signed [HEIGHT_W-1:0] height;
  logic signed [SPEED_ROOT_W+1:0] cap_operand;

  always_ff @(posedge clk) begin
    along_operand <= along_in;
    dir_operand[0] <= req_dir_x;
    dir_operand[1] <= req_dir_z;
    height <= HEIGHT_W'(req_span);
    cap_operand <= (SPEED_ROOT_W + 2)'(req_speed_root) + (SPEED_ROOT_W + 2)'(1);
  end

  for (genvar k = 0; k < 8; k++) begin : g_along
    hbf_geom_mul #(
        .A_W(AXIS_W),
        .B_W(DIR_W)
    ) u_mul (
        .clk    (clk),
        .a      (along_operand[k]),
        .b      (dir_operand[k%2]),
        .product(along_product[k])
    );
  end

  // chord bounds: h^2 and the cap v h / 2
  logic signed [2*HEIGHT_W-1:0] height_square;
  logic signed [HEIGHT_W+SPEED_ROOT_W+1:0] cap_product;

  hbf_geom_mul #(
      .A_W(HEIGHT_W),
      .B_W(HEIGHT_W)
  ) u_mul_height (
      .clk    (clk),
      .a      (height),
      .b      (height),
      .product(height_square)
  );

  hbf_geom_mul #(
      .A_W(HEIGHT_W),
      .B_W(SPEED_ROOT_W + 2)
  ) u_mul_cap (
      .clk    (clk),
      .a      (height),
      .b      (cap_operand),
      .product(cap_product)
  );

  // inputs held beside the operands and the products
  logic valid_m[3];
  sets_t sets_m[3];
  logic signed [AXIS_W-1:0] radial_m[3][2];
  logic [ROOT_W-1:0] source_m[3][2];
  logic signed [AXIS_W-1:0] plane_end[2];
  logic first_lower;
  logic signed [AXIS_W-1:0] plane_low_m[1:2];
  logic before_m[3];
  logic short_m[3];
  logic [SPEED_W-1:0] speed2_m[3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_m[0] <= 1'b0;
      valid_m[1] <= 1'b0;
      valid_m[2] <= 1'b0;
    end else begin
      valid_m[0] <= req_valid;
      valid_m[1] <= valid_m[0];
      valid_m[2] <= valid_m[1];
    end
    sets_m[0] <= sets_in;
    radial_m[0][0] <= req_first.radial;
    radial_m[0][1] <= req_last.radial;
    source_m[0][0] <= req_first.source;
    source_m[0][1] <= req_last.source;
    plane_end[0] <= AXIS_W'(req_first.point_z) - AXIS_W'(surface_z);
    plane_end[1] <= AXIS_W'(req_last.point_z) - AXIS_W'(surface_z);
    first_lower <= req_first.point_z < req_last.point_z;
    before_m[0] <= req_before_focal;
    short_m[0] <= req_span <= depth_t'(1);
    speed2_m[0] <= req_speed2;
    plane_low_m[1] <= first_lower ? plane_end[0] : plane_end[1];
    plane_low_m[2] <= plane_low_m[1];
    for (int s = 1; s < 3; s++) begin
      sets_m[s]   <= sets_m[s-1];
      radial_m[s] <= radial_m[s-1];
      source_m[s] <= source_m[s-1];
      before_m[s] <= before_m[s-1];
      short_m[s]  <= short_m[s-1];
      speed2_m[s] <= speed2_m[s-1];
    end
  end

  // least distances over the interval: the end nearer the point, or zero
  // when the nearest sample point lies strictly inside
  logic signed [ALONG_W-1:0] along[4];
  logic signed [AXIS_W-1:0] reach_receive;
  logic signed [AXIS_W-1:0] reach_source;

  always_comb begin
    for (int k = 0; k < 4; k++) begin
      along[k] = ALONG_W'(along_product[2*k]) + ALONG_W'(along_product[2*k+1]);
    end

    if (kind != PROBE_CONVEX) begin
      reach_receive = plane_low_m[2];
    end else if (along[0] >= 0) begin
      reach_receive = radial_m[2][0];
    end else if (along[1] <= 0) begin
      reach_receive = radial_m[2][1];
    end else begin
      reach_receive = '0;
    end

    if (along[2] >= 0) begin
      reach_source = AXIS_W'({1'b0, source_m[2][0]});
    end else if (along[3] <= 0) begin
      reach_source = AXIS_W'({1'b0, source_m[2][1]});
    end else begin
      reach_source = '0;
    end
  end

  logic valid_r;
  sets_t sets_r;
  logic signed [AXIS_W-1:0] reach_r[2];
  logic [CAP_W-1:0] cap_r;
  logic before_r;
  logic short_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= valid_m[2];
    end
    sets_r <= sets_m[2];
    reach_r[0] <= reach_receive;
    reach_r[1] <= reach_source;
    cap_r <= CAP_W'((cap_product + 1) >>> 1);
    before_r <= before_m[2];
    short_r <= short_m[2];
  end

  // v^2 h^2
  logic signed [NEED_W:0] need_product;

  hbf_geom_mul #(
      .A_W(2 * HEIGHT_W),
      .B_W(SPEED_W + 1)
  ) u_mul_need (
      .clk    (clk),
      .a      (height_square),
      .b      ((SPEED_W + 1)'(speed2_m[2])),
      .product(need_product)
  );

  logic valid_n;
  sets_t sets_n;
  logic signed [AXIS_W-1:0] reach_n[2];
  logic [CAP_W-1:0] cap_n;
  logic before_n;
  logic short_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_n <= 1'b0;
    end else begin
      valid_n <= valid_r;
    end
    sets_n <= sets_r;
    reach_n <= reach_r;
    cap_n <= cap_r;
    before_n <= before_r;
    short_n <= short_r;
  end

  // least j with v^2 h^2 <= 2^(j + 3) x, from the bit lengths of both sides
  // and one comparison
  logic [NEED_W-1:0] need;
  logic [LENGTH_W-1:0] need_length;
  logic [SAG_W-1:0] sag[2];

  logic unused_inputs;

  assign need = NEED_W'(need_product);
  assign unused_inputs = ^{
    need_product[NEED_W],
    req_first.line,
    req_first.transmit,
    req_last.line,
    req_last.transmit
  };

  always_comb begin
    need_length = '0;
    for (int b = 0; b < NEED_W; b++) begin
      if (need[b]) need_length = LENGTH_W'(b + 1);
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_sag
    logic [DISTANCE_W-1:0] reach;
    logic [LENGTH_W-1:0] reach_length;
    logic signed [LENGTH_W:0] length_gap;
    logic [LENGTH_W-1:0] shift;
    logic [NEED_W+DISTANCE_W-1:0] reach_shifted;
    logic [LENGTH_W-1:0] power;

    assign reach = DISTANCE_W'(reach_n[k]) << REACH_SHIFT;

    always_comb begin
      reach_length = '0;
      for (int b = 0; b < DISTANCE_W; b++) begin
        if (reach[b]) reach_length = LENGTH_W'(b + 1);
      end
      length_gap = (LENGTH_W + 1)'(need_length) - (LENGTH_W + 1)'(reach_length);
      shift = (length_gap > 0) ? LENGTH_W'(length_gap) : '0;
      reach_shifted = (NEED_W + DISTANCE_W)'(reach) << shift;
      power = shift + LENGTH_W'((NEED_W + DISTANCE_W)'(need) > reach_shifted);

      if (short_n) begin
        sag[k] = '0;
      end else if (reach_n[k] <= 0 || power >= LENGTH_W'(SAG_W - 1)) begin
        sag[k] = SAG_W'(cap_n);
      end else begin
        sag[k] = SAG_W'(1) << power;
        if (SAG_W'(cap_n) < sag[k]) sag[k] = SAG_W'(cap_n);
      end
    end
  end

  // sags of the receive and transmit terms
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_valid <= 1'b0;
    end else begin
      set_valid <= valid_n;
    end
    set.counted_low <= sets_n.counted_low;
    set.counted_high <= sets_n.counted_high;
    set.weighted_low <= sets_n.weighted_low;
    set.weighted_high <= sets_n.weighted_high;
    set.counted <= sets_n.counted;
    set.weighted <= sets_n.weighted;
    set.on_array <= sets_n.on_array;
    set.sag_high <= '0;
    set.sag_low <= SAG_W'(sag[0]);
    if (tx_mode == TX_FOCUSED && before_n) begin
      set.sag_high <= sag[1];
    end else if (tx_mode != TX_PLANE) begin
      set.sag_low <= sag[0] + sag[1];
    end
  end

endmodule
