module hbf_interp
  import hbf_pkg::*;
#(
    parameter int unsigned LANE_COUNT = LANES
) (
    input logic clk,
    input logic rst_n,
    hbf_ctl_if.engine ctl,

    input logic in_valid,
    input logic [INTERP_SET_W-1:0] in_set,
    input logic [LANE_COUNT-1:0][FRAC_W-1:0] in_frac,
    input sample_t [LANE_COUNT-1:0][TAPS-1:0] in_data,

    output logic out_valid,
    output interp_t [LANE_COUNT-1:0] out_sample
);

  localparam int unsigned ROW_SEL_W = $clog2(INTERP_ROWS);
  localparam int unsigned TAP_SEL_W = $clog2(TAPS);
  localparam int unsigned COEF_FRAC_W = 14;
  localparam int unsigned OUT_FRAC_W = 1;
  localparam int unsigned BLEND_W = COEF_W + SUBPHASE_W;
  localparam int unsigned PRODUCT_W = SAMPLE_W + BLEND_W;
  localparam int unsigned SUM_W = PRODUCT_W + 3;
  localparam int unsigned SHIFT = COEF_FRAC_W - OUT_FRAC_W + SUBPHASE_W;
  localparam int unsigned SET_ENTRIES = INTERP_ROWS * TAPS;
  localparam int unsigned SET_SHIFT = $clog2(INTERP_SET_STRIDE);
  localparam int unsigned UNIT_TAP = WINDOW_PRE + 1;
  localparam int unsigned STAGES = 6;

  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  localparam coef_t UNIT_COEF = coef_t'(1 << COEF_FRAC_W);
  localparam sum_t OUT_MAX = sum_t'(2 ** (INTERP_W - 1) - 1);
  localparam sum_t OUT_MIN = -sum_t'(2 ** (INTERP_W - 1));

  typedef logic [ROW_SEL_W-1:0] row_t;

  logic write_enable;
  logic [TBL_INDEX_W-SET_SHIFT-1:0] write_set;
  logic [SET_SHIFT-1:0] write_word;
  row_t write_row;
  logic [TAP_SEL_W-1:0] write_tap;
  row_t row[LANE_COUNT];

  // The sets are packed so that synthesis keeps them as flip-flops. As an
  // unpacked array the flow infers a memory past its 4,096-bit limit.
  coef_t [INTERP_SETS-1:0][INTERP_ROWS-1:0][TAPS-1:0] set_coef;
  coef_t [INTERP_ROWS-1:0][TAPS-1:0] coef;

  // table write decode
  assign write_set = ctl.tbl_index[TBL_INDEX_W-1:SET_SHIFT];
  assign write_word = ctl.tbl_index[SET_SHIFT-1:0];
  assign write_row = write_word[TAP_SEL_W+:ROW_SEL_W];
  assign write_tap = write_word[TAP_SEL_W-1:0];
  assign write_enable = ctl.tbl_valid && ctl.tbl_id == TBL_INTERP
      && write_word < SET_SHIFT'(SET_ENTRIES)
      && write_set < (TBL_INDEX_W - SET_SHIFT)'(INTERP_SETS);

  always_comb begin
    for (int l = 0; l < LANE_COUNT; l++) begin
      row[l] = row_t'(in_frac[l][FRAC_W-1-:PHASE_W]);
    end
  end

  for (genvar k = 0; k < INTERP_SETS; k++) begin : g_set
    // the last row resets to the one-sample delay
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int r = 0; r < INTERP_ROWS; r++) begin
          for (int t = 0; t < TAPS; t++) begin
            set_coef[k][r][t] <= (r == PHASES && t == UNIT_TAP) ? UNIT_COEF : '0;
          end
        end
      end else if (write_enable && write_set == (TBL_INDEX_W - SET_SHIFT)'(k)) begin
        set_coef[k][write_row][write_tap] <= ctl.tbl_data[COEF_W-1:0];
      end
    end
  end

  // the set is chosen once for the engine, the rows per lane
  assign coef = set_coef[in_set];

  logic [STAGES-1:0] valid_q;
  sum_t [LANE_COUNT-1:0] sum_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  // The lanes are separate modules so that synthesis maps sixteen small
  // netlists. As one module the flow spent over an hour in technology mapping.
  for (genvar l = 0; l < LANE_COUNT; l++) begin : g_lane
    hbf_interp_lane #(
        .ROW_SEL_W(ROW_SEL_W),
        .SUM_W    (SUM_W),
        .SHIFT    (SHIFT)
    ) u_lane (
        .clk     (clk),
        .coef    (coef),
        .row     (row[l]),
        .subphase(in_frac[l][SUBPHASE_W-1:0]),
        .data    (in_data[l]),
        .sum     (sum_q[l])
    );
  end

  // scale and saturate
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANE_COUNT; l++) begin
      out_sample[l] <= saturate(sum_q[l] >>> SHIFT);
    end
  end

  assign out_valid = valid_q[STAGES-1];

  function automatic interp_t saturate(input sum_t value);
    if (value > OUT_MAX) begin
      return OUT_MAX[INTERP_W-1:0];
    end
    if (value < OUT_MIN) begin
      return OUT_MIN[INTERP_W-1:0];
    end
    return value[INTERP_W-1:0];
  endfunction

endmodule
