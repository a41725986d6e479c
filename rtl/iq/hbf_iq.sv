module hbf_iq
  import hbf_pkg::*;
  import hbf_iq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    hbf_ctl_if.iq ctl,
    hbf_strm_if.sink rf,
    hbf_strm_if.source iq
);

  localparam int unsigned MIX_STAGE = 1 + MIX_LAT;
  localparam int unsigned READ_STAGE = MIX_STAGE + 1;
  localparam int unsigned MAC_STAGE = READ_STAGE + 1;
  localparam int unsigned LAST_STAGE = MAC_STAGE + MAC_LAT;
  localparam int unsigned OUT_DEPTH = 32;
  localparam int unsigned OUT_W = $clog2(OUT_DEPTH);
  localparam int unsigned DECIM_W = 5;

  typedef struct packed {
    logic live;
    logic out;
    logic iq_sample;
    logic emit;
    depth_t depth;
    logic [1:0] set;
    logic [TAP_W:0] taps;
    logic [SHIFT_W-1:0] shift;
    strm_t word;
  } stage_t;

  // input acceptance against reserved output space
  logic accept;
  logic [OUT_W:0] reserved_q;
  logic ready_q;
  logic out_pop;
  logic reserve;
  logic [OUT_W:0] reserved_next;

  assign accept = rf.valid && ready_q;
  assign reserved_next = reserved_q + (OUT_W + 1)'(reserve) - (OUT_W + 1)'(out_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_q <= '0;
      ready_q <= 1'b0;
    end else begin
      reserved_q <= reserved_next;
      ready_q <= (reserved_next < (OUT_W + 1)'(OUT_DEPTH));
    end
  end

  assign rf.ready = ready_q;

  // event parameters, taken at the event start
  strm_t in_word;
  iq_param_t param_q;
  iq_param_t param;
  iq_param_t start_param;

  assign in_word = rf.data;

  always_comb begin
    start_param.out_iq = ctl.ctx_cfg[in_word.ctx].out_iq;
    start_param.decim_last = (ctl.ctx_cfg[in_word.ctx].decim == '0) ? '0 : ctl.ctx_cfg[in_word.ctx].decim - 1'b1;
    start_param.taps = (ctl.ctx_cfg[in_word.ctx].iq_taps > 7'(IQ_TAPS)) ? (TAP_W + 1)'(IQ_TAPS)
        : (TAP_W + 1)'(ctl.ctx_cfg[in_word.ctx].iq_taps);
    start_param.set = ctl.ctx_cfg[in_word.ctx].iq_set;
    start_param.step = ctl.ctx_cfg[in_word.ctx].nco_step;
    start_param.shift = ctl.ctx_cfg[in_word.ctx].iq_shift;
  end

  assign param = (in_word.kind == STRM_EVENT_START) ? start_param : param_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      param_q <= '0;
    end else if (accept) begin
      param_q <= param;
    end
  end

  // per-line decimation phase and output count
  logic [DECIM_W-1:0] phase_count_q[MAX_LINES];
  depth_t out_count_q[MAX_LINES];
  logic [DECIM_W-1:0] phase_sel;
  depth_t out_sel;
  logic in_iq_sample;
  logic in_iq_line_end;
  logic in_emit;
  strm_t in_out_word;

  assign phase_sel = phase_count_q[in_word.line];
  assign out_sel = out_count_q[in_word.line];
  assign in_iq_sample = param.out_iq && (in_word.kind == STRM_SAMPLE);
  assign in_iq_line_end = param.out_iq && (in_word.kind == STRM_LINE_END);
  assign in_emit = (phase_sel == '0);
  assign reserve = accept && (!in_iq_sample || in_emit);

  always_comb begin
    in_out_word = in_word;
    if (in_iq_sample || in_iq_line_end) begin
      in_out_word.depth = out_sel;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < MAX_LINES; l++) begin
        phase_count_q[l] <= '0;
        out_count_q[l]   <= '0;
      end
    end else if (accept && (in_word.kind == STRM_EVENT_START)) begin
      for (int l = 0; l < MAX_LINES; l++) begin
        phase_count_q[l] <= '0;
        out_count_q[l]   <= '0;
      end
    end else if (accept && in_iq_sample) begin
      phase_count_q[in_word.line] <= (phase_sel == param.decim_last) ? '0 : phase_sel + 1'b1;
      out_count_q[in_word.line]   <= out_sel + depth_t'(in_emit);
    end
  end

  // word pipeline
  stage_t stage_q[1:LAST_STAGE];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_q[1].live <= 1'b0;
    end else begin
      stage_q[1].live <= accept;
    end
  end

  always_ff @(posedge clk) begin
    stage_q[1].out <= !in_iq_sample || in_emit;
    stage_q[1].iq_sample <= in_iq_sample;
    stage_q[1].emit <= in_emit;
    stage_q[1].depth <= in_word.depth;
    stage_q[1].set <= param.set;
    stage_q[1].taps <= param.taps;
    stage_q[1].shift <= param.shift;
    stage_q[1].word <= in_out_word;
  end

  for (genvar s = 2; s <= LAST_STAGE; s++) begin : g_stage
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_q[s].live <= 1'b0;
      end else begin
        stage_q[s].live <= stage_q[s-1].live;
      end
    end

    always_ff @(posedge clk) begin
      stage_q[s].out <= stage_q[s-1].out;
      stage_q[s].iq_sample <= stage_q[s-1].iq_sample;
      stage_q[s].emit <= stage_q[s-1].emit;
      stage_q[s].depth <= stage_q[s-1].depth;
      stage_q[s].set <= stage_q[s-1].set;
      stage_q[s].taps <= stage_q[s-1].taps;
      stage_q[s].shift <= stage_q[s-1].shift;
      stage_q[s].word <= stage_q[s-1].word;
    end
  end

  // mixer
  logic [NCO_W-1:0] step_q;
  mix_t mix_i;
  mix_t mix_q;

  always_ff @(posedge clk) begin
    if (accept) begin
      step_q <= param.step;
    end
  end

  hbf_iq_mixer u_mixer (
      .clk  (clk),
      .x    (stage_q[1].word.data[RF_W-1:0]),
      .depth(stage_q[1].depth),
      .step (step_q),
      .i_out(mix_i),
      .q_out(mix_q)
  );

  // history write and read, newest sample bypassed
  logic hist_write;
  logic hist_read;
  logic [IQ_TAPS-1:0][2*MIX_W-1:0] hist_data;
  logic [2*MIX_W-1:0] newest_q;

  assign hist_write = stage_q[MIX_STAGE].live && stage_q[MIX_STAGE].iq_sample;
  assign hist_read  = hist_write && stage_q[MIX_STAGE].emit;

  hbf_iq_hist u_hist (
      .clk        (clk),
      .write_valid(hist_write),
      .write_line (stage_q[MIX_STAGE].word.line),
      .write_bank (stage_q[MIX_STAGE].depth[TAP_W-1:0]),
      .write_data ({mix_q, mix_i}),
      .read_valid (hist_read),
      .read_line  (stage_q[MIX_STAGE].word.line),
      .read_data  (hist_data)
  );

  always_ff @(posedge clk) begin
    newest_q <= {mix_q, mix_i};
  end

  // coefficients of the event's set
  coef_t [IQ_TAPS-1:0] coef;

  hbf_iq_coef u_coef (
      .clk      (clk),
      .tbl_valid(ctl.tbl_valid),
      .tbl_id   (ctl.tbl_id),
      .tbl_index(ctl.tbl_index),
      .tbl_data (ctl.tbl_data[COEF_W-1:0]),
      .read_set (stage_q[MIX_STAGE].set),
      .coef     (coef)
  );

  // mask unused taps, then turn tap order into bank order:
  // bank b holds depth n - t with t = (n - b) mod 64
  logic [TAP_W-1:0] newest_bank;
  coef_t [IQ_TAPS-1:0] coef_masked;
  coef_t [TAP_W:0][IQ_TAPS-1:0] coef_rotate;
  mix_t [IQ_TAPS-1:0] data_i;
  mix_t [IQ_TAPS-1:0] data_q;
  mix_t [IQ_TAPS-1:0] tap_i_q;
  mix_t [IQ_TAPS-1:0] tap_q_q;
  coef_t [IQ_TAPS-1:0] tap_coef_q;

  assign newest_bank = stage_q[READ_STAGE].depth[TAP_W-1:0];

  // tap 0 is the newest sample and always present
  for (genvar t = 0; t < IQ_TAPS; t++) begin : g_mask
    logic present;

    if (t == 0) begin : g_newest
      assign present = 1'b1;
    end else begin : g_older
      assign present = (depth_t'(t) <= stage_q[READ_STAGE].depth);
    end

    assign coef_masked[t] = ((7'(t) < stage_q[READ_STAGE].taps) && present) ? coef[t] : '0;
    assign coef_rotate[0][t] = coef_masked[IQ_TAPS-1-t];
  end

  // reversed taps rotated by (63 - n) mod 64, one level per bit
  for (genvar level = 0; level < TAP_W; level++) begin : g_rotate
    for (genvar b = 0; b < IQ_TAPS; b++) begin : g_bank
      assign coef_rotate[level+1][b] = newest_bank[level] ? coef_rotate[level][b]
          : coef_rotate[level][(b+(2**level))%IQ_TAPS];
    end
  end

  for (genvar b = 0; b < IQ_TAPS; b++) begin : g_data
    assign {data_q[b], data_i[b]} = (TAP_W'(b) == newest_bank) ? newest_q : hist_data[b];
  end

  always_ff @(posedge clk) begin
    tap_i_q <= data_i;
    tap_q_q <= data_q;
    tap_coef_q <= coef_rotate[TAP_W];
  end

  // one multiplier array per rail
  iq_t out_i;
  iq_t out_q;

  hbf_iq_mac u_mac_i (
      .clk   (clk),
      .data  (tap_i_q),
      .coef  (tap_coef_q),
      .shift (stage_q[MAC_STAGE].shift),
      .result(out_i)
  );

  hbf_iq_mac u_mac_q (
      .clk   (clk),
      .data  (tap_q_q),
      .coef  (tap_coef_q),
      .shift (stage_q[MAC_STAGE].shift),
      .result(out_q)
  );

  // output queue
  logic out_push;
  strm_t out_word;
  logic [OUT_W:0] out_count;
  strm_t out_head;

  assign out_push = stage_q[LAST_STAGE].live && stage_q[LAST_STAGE].out;

  always_comb begin
    out_word = stage_q[LAST_STAGE].word;
    if (stage_q[LAST_STAGE].iq_sample) begin
      out_word.data = {out_q, out_i};
    end
  end

  hbf_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(strm_t))
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (out_push),
      .push_data(out_word),
      .pop      (out_pop),
      .count    (out_count),
      .head     (out_head)
  );

  assign out_pop  = iq.valid && iq.ready;
  assign iq.valid = (out_count != '0);
  assign iq.data  = out_head;

endmodule
