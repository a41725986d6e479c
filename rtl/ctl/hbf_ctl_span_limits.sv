module hbf_ctl_span_limits
  import hbf_pkg::*;
  import hbf_geom_pkg::*;
#(
    localparam int unsigned SPECIALS  = 10,
    localparam int unsigned SPECIAL_W = $clog2(SPECIALS)
) (
    input logic clk,
    input logic rst_n,

    input logic clear,
    input logic [7:0] elements,
    input depth_t samples,
    input tx_mode_e tx_mode,

    input logic const_valid,
    input logic [23:0] line_half,
    input logic [23:0] half_step,

    input logic line_write,
    input logic [LINE_W-1:0] line_index,
    input line_const_t line_const,

    output logic   crossing_busy,
    output logic   half_pending,
    output logic   half_valid,
    output depth_t half_depth,

    input logic [LINE_W-1:0] special_line,
    input logic [SPECIAL_W-1:0] special_kind,
    output logic special_valid,
    output depth_t special_depth
);

  localparam int unsigned DIV_NUM_W = 34;
  localparam int unsigned DIV_DEN_W = 26;
  localparam int unsigned ENDS = 4;
  localparam int unsigned CROSSINGS = 2 * ENDS;
  localparam int unsigned FOCAL_BEFORE = CROSSINGS;
  localparam int unsigned FOCAL_AFTER = CROSSINGS + 1;

  // aperture positions in 2^-24 element, half-width steps in 2^-24 element
  // per sample
  localparam int unsigned ELEMENT_FRAC_W = 24;
  localparam int unsigned HALF_ELEMENT_SHIFT = ELEMENT_FRAC_W - 1;

  // depth at which the half-width reaches half the array
  logic half_start;
  logic half_done;
  logic [DIV_NUM_W-1:0] quotient_half;
  assign half_start = const_valid;

  hbf_geom_div #(
      .NUM_W(DIV_NUM_W),
      .DEN_W(DIV_DEN_W)
  ) u_div_half (
      .clk(clk),
      .rst_n(rst_n),
      .start(half_start),
      .numerator  ((DIV_NUM_W'(elements) <<< HALF_ELEMENT_SHIFT) + DIV_NUM_W'(line_half) -
                   DIV_NUM_W'(1)),
      .denominator((line_half != '0) ? DIV_DEN_W'(line_half) : DIV_DEN_W'(1)),
      .done(half_done),
      .quotient(quotient_half)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_valid   <= 1'b0;
      half_pending <= 1'b0;
    end else begin
      if (half_start) begin
        half_pending <= 1'b1;
        half_valid   <= line_half != '0;
      end
      if (half_done) begin
        half_pending <= 1'b0;
        half_valid   <= half_valid && (quotient_half < DIV_NUM_W'(samples));
      end
    end
    if (half_done) begin
      half_depth <= depth_t'(quotient_half);
    end
  end

  // aperture ends, growing and then limited, against both array ends
  logic signed [DIV_NUM_W-1:0] center0;
  logic signed [DIV_NUM_W-1:0] limit;
  logic signed [DIV_NUM_W-1:0] top;
  logic signed [DIV_NUM_W-1:0] end_start[ENDS];
  logic signed [DIV_DEN_W-1:0] end_rate [ENDS];

  assign center0 = DIV_NUM_W'(line_const.ap_center0) <<< (ELEMENT_FRAC_W - CENTER_FRAC_W);
  assign limit = DIV_NUM_W'(elements) <<< HALF_ELEMENT_SHIFT;
  assign top = (DIV_NUM_W'(elements) - DIV_NUM_W'(1)) <<< ELEMENT_FRAC_W;
  assign end_start[0] = center0;
  assign end_start[1] = center0;
  assign end_start[2] = center0 - limit;
  assign end_start[3] = center0 + limit;
  assign end_rate[0] = DIV_DEN_W'(line_const.ap_center_step) - DIV_DEN_W'({1'b0, half_step});
  assign end_rate[1] = DIV_DEN_W'(line_const.ap_center_step) + DIV_DEN_W'({1'b0, half_step});
  assign end_rate[2] = DIV_DEN_W'(line_const.ap_center_step);
  assign end_rate[3] = DIV_DEN_W'(line_const.ap_center_step);

  logic go;
  logic [LINE_W-1:0] div_line;
  logic focal_inside;
  logic signed [DIV_NUM_W-1:0] distance[CROSSINGS];
  logic signed [DIV_DEN_W-1:0] rate[CROSSINGS];

  assign focal_inside = (tx_mode == TX_FOCUSED) && (line_const.focal_sample != '0) &&
      (line_const.focal_sample < samples);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      go <= 1'b0;
    end else begin
      go <= line_write;
    end
    if (line_write) begin
      div_line <= line_index;
      for (int k = 0; k < CROSSINGS; k++) begin
        distance[k] <= ((k % 2 == 1) ? top : '0) - end_start[k/2];
        rate[k] <= end_rate[k/2];
      end
    end
  end

  logic [CROSSINGS-1:0] crossing_ok;
  logic [CROSSINGS-1:0] div_ok;
  logic [CROSSINGS-1:0] div_done;
  logic [DIV_NUM_W-1:0] quotient[CROSSINGS];

  for (genvar k = 0; k < CROSSINGS; k++) begin : g_crossing
    logic [DIV_NUM_W-1:0] distance_abs;
    logic [DIV_DEN_W-1:0] rate_abs;

    assign distance_abs = distance[k][DIV_NUM_W-1] ? DIV_NUM_W'(-distance[k]) : distance[k];
    assign rate_abs = rate[k][DIV_DEN_W-1] ? DIV_DEN_W'(-rate[k]) : rate[k];
    assign crossing_ok[k] = (distance[k] != '0) && (rate[k] != '0) &&
        (distance[k][DIV_NUM_W-1] == rate[k][DIV_DEN_W-1]);

    hbf_geom_div #(
        .NUM_W(DIV_NUM_W),
        .DEN_W(DIV_DEN_W)
    ) u_div (
        .clk        (clk),
        .rst_n      (rst_n),
        .start      (go),
        .numerator  (crossing_ok[k] ? distance_abs : '0),
        .denominator(crossing_ok[k] ? rate_abs : DIV_DEN_W'(1)),
        .done       (div_done[k]),
        .quotient   (quotient[k])
    );
  end

  logic div_active;
  logic unused_bits;

  assign unused_bits = ^{div_done[CROSSINGS-1:1], line_const.origin_x, line_const.origin_z,
                         line_const.dir_x, line_const.dir_z, line_const.s2};

  // special checkpoints of every line
  logic [SPECIALS-1:0] valid_table[MAX_LINES];
  depth_t kind_depth[SPECIALS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      div_active <= 1'b0;
      div_ok <= '0;
      for (int l = 0; l < MAX_LINES; l++) valid_table[l] <= '0;
    end else begin
      if (clear) begin
        for (int l = 0; l < MAX_LINES; l++) valid_table[l] <= '0;
      end
      if (line_write) begin
        div_active <= 1'b1;
        valid_table[line_index][FOCAL_BEFORE] <= focal_inside;
        valid_table[line_index][FOCAL_AFTER] <= focal_inside;
      end
      if (go) begin
        div_ok <= crossing_ok;
      end
      if (div_done[0]) begin
        div_active <= 1'b0;
        for (int k = 0; k < CROSSINGS; k++) begin
          valid_table[div_line][k] <= div_ok[k] && (quotient[k] < DIV_NUM_W'(samples));
        end
      end
    end
  end

  // Each kind has a table of its own, so that no table passes the flow's
  // memory limit at 32 lines.
  for (genvar k = 0; k < SPECIALS; k++) begin : g_depth_table
    depth_t depth_table[MAX_LINES];

    if (k < CROSSINGS) begin : g_crossing
      always_ff @(posedge clk) begin
        if (div_done[0]) begin
          depth_table[div_line] <= depth_t'(quotient[k]);
        end
      end
    end else begin : g_focal
      always_ff @(posedge clk) begin
        if (line_write) begin
          depth_table[line_index] <= (k == FOCAL_BEFORE) ? line_const.focal_sample - 1'b1
                                                         : line_const.focal_sample;
        end
      end
    end

    assign kind_depth[k] = depth_table[special_line];
  end

  assign crossing_busy = div_active || go;
  assign special_valid = valid_table[special_line][special_kind];
  assign special_depth = kind_depth[special_kind];

endmodule
