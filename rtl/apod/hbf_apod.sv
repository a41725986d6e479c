module hbf_apod
  import hbf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    hbf_ctl_if.engine ctl,

    input logic in_valid,
    input ctx_t in_ctx,
    input logic [GROUP_W-1:0] in_group,
    input depth_t in_depth,
    input logic signed [23:0] in_center0,
    input logic signed [23:0] in_center_step,
    input logic [23:0] in_half_step,

    output logic out_valid,
    output weight_t [LANES-1:0] out_weight,
    output logic [LANES-1:0] out_inside
);

  localparam int unsigned FRAC = 24;
  localparam int unsigned CENTER0_SHIFT = FRAC - 16;
  localparam int unsigned CENTER_W = 40;
  localparam int unsigned OFFSET_W = CENTER_W + 1;
  localparam int unsigned HALF_W = 31;
  localparam int unsigned HALF_RAW_W = DEPTH_W + 24;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned MANT_W = 16;
  localparam int unsigned NORM_SHIFT_W = 4;
  localparam int unsigned SEED_INDEX_W = 6;
  localparam int unsigned NORM_W = MANT_W + 2;
  localparam int unsigned SCALED_W = NORM_W + MANT_W;
  localparam int unsigned INDEX_W = $clog2(WINDOW_ENTRIES);
  // Dn * Rc is the ratio D / H scaled by 2^31
  localparam int unsigned RATIO_FRAC = 31;
  localparam int unsigned INDEX_SHIFT = RATIO_FRAC - (INDEX_W - 1);
  localparam int unsigned CENTRED_W = SCALED_W - INDEX_SHIFT + 1;
  localparam int unsigned STAGES = 13;
  localparam int unsigned HALF_MIN_EXP = FRAC - 1;
  localparam int unsigned HALF_MAX_EXP = HALF_MIN_EXP + $clog2(MAX_ELEMENTS);

  typedef logic signed [CENTER_W-1:0] center_t;
  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic [HALF_W-1:0] half_t;
  typedef logic [MANT_W-1:0] mant_t;
  typedef logic signed [NORM_W-1:0] norm_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic [(1<<SEED_INDEX_W)-1:0][MANT_W-1:0] seed_table_t;

  // reciprocal seeds, floor(2^23 / (129 + 2j))
  function automatic seed_table_t build_seed_table();
    seed_table_t table_value;
    for (int j = 0; j < (1 << SEED_INDEX_W); j++) begin
      table_value[j] = MANT_W'((1 << 23) / (129 + 2 * j));
    end
    return table_value;
  endfunction

  localparam seed_table_t SEED_TABLE = build_seed_table();

  // element count per probe
  logic [COUNT_W-1:0] element_count[PROBES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < PROBES; p++) begin
        element_count[p] <= '0;
      end
    end else if (ctl.tbl_valid && ctl.tbl_id == TBL_PROBE && ctl.tbl_index[1:0] == 2'd1
        && ctl.tbl_index < TBL_INDEX_W'(PROBES * 4)) begin
      element_count[ctl.tbl_index[3:2]] <= (ctl.tbl_data[COUNT_W-1:0] > COUNT_W'(MAX_ELEMENTS))
          ? COUNT_W'(MAX_ELEMENTS) : ctl.tbl_data[COUNT_W-1:0];
    end
  end

  logic [STAGES-1:0] valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[STAGES-1];

  // per-line values, stages 1 to 9
  logic [GROUP_W-1:0] group_q[1:8];
  logic [COUNT_W-1:0] count_q[1:8];
  depth_t depth_1;
  logic signed [23:0] center0_1;
  logic signed [23:0] center_step_1;
  logic [23:0] half_step_1;
  center_t center_base_2;
  center_t center_move_2;
  logic [HALF_RAW_W-1:0] half_raw_2;
  center_t center_q[3:7];
  half_t half_limited_3;
  half_t half_q[4:8];
  logic [NORM_SHIFT_W-1:0] shift_q[5:8];
  mant_t mant_5;
  mant_t mant_6;
  mant_t seed_6;
  logic [2*MANT_W-1:0] check_7;
  mant_t seed_7;
  logic [MANT_W+1:0] correction_8;
  mant_t seed_8;
  mant_t recip_9;
  logic [2*MANT_W+1:0] refined;

  assign refined = seed_8 * correction_8;

  always_ff @(posedge clk) begin
    // capture
    group_q[1] <= in_group;
    count_q[1] <= element_count[ctl.ctx_cfg[in_ctx].probe];
    depth_1 <= in_depth;
    center0_1 <= in_center0;
    center_step_1 <= in_center_step;
    half_step_1 <= in_half_step;

    // depth products
    center_base_2 <= center_t'(center0_1) <<< CENTER0_SHIFT;
    center_move_2 <= $signed({1'b0, depth_1}) * center_step_1;
    half_raw_2 <= depth_1 * half_step_1;

    // centre, half-width limited to the array
    center_q[3] <= center_base_2 + center_move_2;
    if (half_raw_2 > HALF_RAW_W'(count_q[2]) << HALF_MIN_EXP) begin
      half_limited_3 <= half_t'(count_q[2]) << HALF_MIN_EXP;
    end else begin
      half_limited_3 <= half_t'(half_raw_2);
    end

    // at least half an element
    half_q[4] <= (half_limited_3 < half_t'(1) << HALF_MIN_EXP)
        ? half_t'(1) << HALF_MIN_EXP : half_limited_3;

    // normalize
    shift_q[5] <= normal_shift(half_q[4]);
    mant_5 <= mant_t'(half_q[4] >> normal_shift(half_q[4]));

    // seed lookup
    mant_6 <= mant_5;
    seed_6 <= SEED_TABLE[mant_5[MANT_W-2-:SEED_INDEX_W]];

    // newton-raphson step
    check_7 <= mant_6 * seed_6;
    seed_7 <= seed_6;
    correction_8 <= (MANT_W + 2)'(1 << (MANT_W + 1)) - (MANT_W + 2)'(check_7 >> (MANT_W - 1));
    seed_8 <= seed_7;
    recip_9 <= mant_t'(refined >> MANT_W);

    for (int s = 2; s <= 8; s++) begin
      group_q[s] <= group_q[s-1];
    end
    for (int s = 2; s <= 8; s++) begin
      count_q[s] <= count_q[s-1];
    end
    for (int s = 4; s <= 7; s++) begin
      center_q[s] <= center_q[s-1];
    end
    for (int s = 5; s <= 8; s++) begin
      half_q[s] <= half_q[s-1];
    end
    for (int s = 6; s <= 8; s++) begin
      shift_q[s] <= shift_q[s-1];
    end
  end

  function automatic logic [NORM_SHIFT_W-1:0] normal_shift(input half_t value);
    logic [NORM_SHIFT_W-1:0] shift;
    shift = NORM_SHIFT_W'(HALF_MIN_EXP - (MANT_W - 1));
    for (int b = HALF_MIN_EXP; b <= HALF_MAX_EXP; b++) begin
      if (value[b]) begin
        shift = NORM_SHIFT_W'(b - (MANT_W - 1));
      end
    end
    return shift;
  endfunction

  // per-lane values, stages 8 to 13
  offset_t offset_8[LANES];
  logic inside_9[LANES];
  norm_t norm_9[LANES];
  logic inside_10[LANES];
  scaled_t scaled_10[LANES];
  logic inside_11[LANES];
  logic [INDEX_W-1:0] index_11[LANES];
  logic inside_12[LANES];
  weight_t table_weight[LANES];

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      // distance from the centre
      offset_8[l] <= (offset_t'({group_q[7], LANE_W'(l)}) <<< FRAC) - offset_t'(center_q[7]);

      // aperture test and scaling
      inside_9[l] <= (COUNT_W'({group_q[8], LANE_W'(l)}) < count_q[8])
          && (offset_8[l] <= offset_t'({1'b0, half_q[8]}))
          && (offset_8[l] >= -offset_t'({1'b0, half_q[8]}));
      norm_9[l] <= norm_t'(offset_8[l] >>> shift_q[8]);

      // window index
      inside_10[l] <= inside_9[l];
      scaled_10[l] <= norm_9[l] * $signed({1'b0, recip_9});
      inside_11[l] <= inside_10[l];
      index_11[l] <= window_index(scaled_10[l]);
      inside_12[l] <= inside_11[l];

      // weight
      out_weight[l] <= inside_12[l] ? table_weight[l] : '0;
      out_inside[l] <= inside_12[l];
    end
  end

  function automatic logic [INDEX_W-1:0] window_index(input scaled_t scaled);
    logic signed [CENTRED_W-1:0] centred;
    centred = CENTRED_W'(scaled >>> INDEX_SHIFT) + CENTRED_W'(WINDOW_ENTRIES / 2);
    if (centred < 0) begin
      return '0;
    end
    if (centred > CENTRED_W'(WINDOW_ENTRIES - 1)) begin
      return '1;
    end
    return centred[INDEX_W-1:0];
  endfunction

  // window copies, written by broadcast
  logic table_write;

  assign table_write = ctl.tbl_valid && ctl.tbl_id == TBL_WINDOW
      && ctl.tbl_index < TBL_INDEX_W'(WINDOW_ENTRIES);

  for (genvar l = 0; l < LANES; l++) begin : g_window
    hbf_ram_1rw #(
        .WORDS(WINDOW_ENTRIES),
        .WIDTH(WEIGHT_W)
    ) u_window (
        .clk  (clk),
        .en   (table_write || valid_q[10]),
        .we   (table_write),
        .addr (table_write ? ctl.tbl_index[INDEX_W-1:0] : index_11[l]),
        .wdata(ctl.tbl_data[WEIGHT_W-1:0]),
        .rdata(table_weight[l])
    );
  end

endmodule
