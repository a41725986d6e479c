module hbf_ctl_check
  import hbf_pkg::*;
  import hbf_ctl_pkg::*;
#(
    parameter int unsigned RATE_LIMIT_KHZ = 40984
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic [SEQ_LEN_W-1:0] length,

    // shadow bank read port
    output logic re,
    output logic [EVT_ADDR_W-1:0] raddr,
    input logic [31:0] rdata,

    // table broadcast, for the span rule
    input logic tbl_valid,
    input table_e tbl_id,
    input logic [TBL_INDEX_W-1:0] tbl_index,
    input logic [31:0] tbl_data,

    output logic busy,
    output logic done,
    output logic accepted,
    output logic [ENTRY_W-1:0] fail_index,
    output check_reason_e fail_reason,
    output logic [15:0] span_max,
    output logic [ENTRY_W-1:0] span_entry,

    // hold-off figures of the shadow entries
    output logic figure_we,
    output logic [ENTRY_W-1:0] figure_entry,
    output figure_t figure_data
);

  localparam int unsigned ENGINE_SHIFT = $clog2(ENGINES);
  localparam int unsigned PER_ENGINE_W = 7 - ENGINE_SHIFT;
  localparam int unsigned RATE_W = PER_ENGINE_W + 16;
  localparam int unsigned CHECK_WORDS = 3;

  typedef struct packed {
    logic lines;
    logic rate;
    logic samples;
    logic fs;
    logic fnum;
    logic decim;
    logic taps;
    logic tx_mode;
  } fail_t;

  // span walk port
  logic span_re;
  logic [EVT_ADDR_W-1:0] span_raddr;

  // range and rate walk
  logic walk_busy;
  logic walk_done;
  logic walk_accepted;
  logic [ENTRY_W-1:0] walk_index;
  check_reason_e walk_reason;

  // issue side
  logic issuing;
  logic [ENTRY_W-1:0] issue_entry;
  logic [1:0] issue_word;
  logic [SEQ_LEN_W-1:0] last_entry;
  logic issue_last;

  // return side
  logic ret_valid;
  logic [1:0] ret_word;
  logic [ENTRY_W-1:0] ret_entry;
  logic ret_last;
  logic [5:0] first_lines;
  logic [1:0] first_tx_mode;
  logic [DEPTH_W-1:0] first_samples;
  logic [15:0] first_fs;

  // evaluation stages
  logic eval_valid;
  logic [ENTRY_W-1:0] eval_entry;
  logic eval_last;
  logic [5:0] eval_lines;
  logic [1:0] eval_tx_mode;
  logic [DEPTH_W-1:0] eval_samples;
  logic [15:0] eval_fs;
  logic [7:0] eval_fnum;
  logic [4:0] eval_decim;
  logic [6:0] eval_taps;
  logic [PER_ENGINE_W-1:0] eval_per_engine;

  logic judge_valid;
  logic [ENTRY_W-1:0] judge_entry;
  logic judge_last;
  fail_t judge_fail;
  logic [RATE_W-1:0] rate_khz;
  check_reason_e first_reason;
  logic unused_reserved;

  assign issue_last = (SEQ_LEN_W'(issue_entry) == last_entry) && (issue_word == 2'(CHECK_WORDS - 1));
  // word 1 bit 15 is reserved
  assign unused_reserved = rdata[15];
  assign re = issuing || span_re;
  assign raddr = issuing ? {issue_entry, EVENT_WORD_W'(issue_word)} : span_raddr;

  // address walk
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing <= 1'b0;
      issue_entry <= '0;
      issue_word <= '0;
      last_entry <= '0;
      walk_busy <= 1'b0;
    end else begin
      if (start && !busy) begin
        walk_busy <= 1'b1;
        issue_entry <= '0;
        issue_word <= '0;
        last_entry <= length - SEQ_LEN_W'(1);
        issuing <= (length != '0) && (length <= SEQ_LEN_W'(SEQ_ENTRIES));
      end else if (issuing) begin
        if (issue_last) begin
          issuing <= 1'b0;
        end else if (issue_word == 2'(CHECK_WORDS - 1)) begin
          issue_word  <= '0;
          issue_entry <= issue_entry + 1'b1;
        end else begin
          issue_word <= issue_word + 1'b1;
        end
      end

      if (walk_done) begin
        walk_busy <= 1'b0;
        issuing <= 1'b0;
      end
    end
  end

  // collect the three words of an entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_valid <= 1'b0;
      ret_word <= '0;
      ret_entry <= '0;
      ret_last <= 1'b0;
      first_lines <= '0;
      first_tx_mode <= '0;
      first_samples <= '0;
      first_fs <= '0;
    end else begin
      ret_valid <= issuing && !walk_done;
      ret_word  <= issue_word;
      ret_entry <= issue_entry;
      ret_last  <= issue_last;
      if (ret_valid && ret_word == 2'd0) begin
        first_lines   <= rdata[5:0];
        first_tx_mode <= rdata[13:12];
      end
      if (ret_valid && ret_word == 2'd1) begin
        first_samples <= rdata[DEPTH_W-1:0];
        first_fs <= rdata[31:16];
      end
    end
  end

  // stage one: fields of the entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eval_valid <= 1'b0;
      eval_entry <= '0;
      eval_last <= 1'b0;
      eval_lines <= '0;
      eval_tx_mode <= '0;
      eval_samples <= '0;
      eval_fs <= '0;
      eval_fnum <= '0;
      eval_decim <= '0;
      eval_taps <= '0;
      eval_per_engine <= '0;
    end else begin
      eval_valid <= ret_valid && (ret_word == 2'd2) && !walk_done;
      eval_entry <= ret_entry;
      eval_last <= ret_last;
      eval_lines <= first_lines;
      eval_tx_mode <= first_tx_mode;
      eval_samples <= first_samples;
      eval_fs <= first_fs;
      eval_fnum <= rdata[7:0];
      eval_decim <= rdata[12:8];
      eval_taps <= rdata[22:16];
      eval_per_engine <= PER_ENGINE_W'((7'(first_lines) + 7'(ENGINES - 1)) >> ENGINE_SHIFT);
    end
  end

  assign rate_khz = RATE_W'(eval_per_engine) * RATE_W'(eval_fs);

  // stage two: rule outcomes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      judge_valid <= 1'b0;
      judge_entry <= '0;
      judge_last  <= 1'b0;
      judge_fail  <= '0;
    end else begin
      judge_valid <= eval_valid && !walk_done;
      judge_entry <= eval_entry;
      judge_last <= eval_last;
      judge_fail.lines <= (eval_lines == '0) || (32'(eval_lines) > MAX_LINES);
      judge_fail.rate <= (32'(rate_khz) > RATE_LIMIT_KHZ);
      judge_fail.samples <= (eval_samples == '0) || (32'(eval_samples) > SAMPLES_MAX);
      judge_fail.fs <= (32'(eval_fs) < FS_KHZ_MIN) || (32'(eval_fs) > FS_KHZ_MAX);
      judge_fail.fnum <= (32'(eval_fnum) < FNUM_MIN) || (32'(eval_fnum) > FNUM_MAX);
      judge_fail.decim <= (eval_decim == '0) || (32'(eval_decim) > DECIM_MAX);
      judge_fail.taps <= (eval_taps == '0) || (32'(eval_taps) > TAPS_MAX);
      judge_fail.tx_mode <= (eval_tx_mode == 2'd3);
    end
  end

  always_comb begin
    first_reason = REASON_NONE;
    if (judge_fail.tx_mode) first_reason = REASON_TX_MODE;
    if (judge_fail.taps) first_reason = REASON_TAPS;
    if (judge_fail.decim) first_reason = REASON_DECIM;
    if (judge_fail.fnum) first_reason = REASON_FNUM;
    if (judge_fail.fs) first_reason = REASON_FS;
    if (judge_fail.samples) first_reason = REASON_SAMPLES;
    if (judge_fail.rate) first_reason = REASON_RATE;
    if (judge_fail.lines) first_reason = REASON_LINES;
  end

  // result of the range and rate walk
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_done <= 1'b0;
      walk_accepted <= 1'b0;
      walk_index <= '0;
      walk_reason <= REASON_NONE;
    end else begin
      walk_done <= 1'b0;
      if (start && !busy && ((length == '0) || (length > SEQ_LEN_W'(SEQ_ENTRIES)))) begin
        walk_done <= 1'b1;
        walk_accepted <= 1'b0;
        walk_index <= '0;
        walk_reason <= REASON_SEQ_LEN;
      end else if (judge_valid && !walk_done && walk_busy) begin
        if (first_reason != REASON_NONE) begin
          walk_done <= 1'b1;
          walk_accepted <= 1'b0;
          walk_index <= judge_entry;
          walk_reason <= first_reason;
        end else if (judge_last) begin
          walk_done <= 1'b1;
          walk_accepted <= 1'b1;
          walk_index <= '0;
          walk_reason <= REASON_NONE;
        end
      end
    end
  end

  // span walk over the entries before the first refused one
  logic entry_valid;
  logic [ENTRY_W-1:0] entry_index;
  logic signed [63:0] entry_start;
  logic signed [63:0] entry_end;
  logic [63:0] entry_behind;
  logic [5:0] entry_lines;
  logic [15:0] entry_fs;
  logic [7:0] entry_step;
  logic figures_busy;
  logic verdict_wait;

  logic span_start;
  logic [SEQ_LEN_W-1:0] span_count;
  logic span_busy;
  logic span_done;
  logic span_fail;
  logic [ENTRY_W-1:0] span_index;
  check_reason_e span_reason;
  logic [SEQ_LEN_W-1:0] walk_length;

  assign span_start = walk_done;
  assign span_count = walk_accepted ? walk_length : SEQ_LEN_W'(walk_index);

  hbf_ctl_span u_span (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (span_start),
      .count     (span_count),
      .re        (span_re),
      .raddr     (span_raddr),
      .rdata     (rdata),
      .tbl_valid (tbl_valid),
      .tbl_id    (tbl_id),
      .tbl_index (tbl_index),
      .tbl_data  (tbl_data),
      .busy      (span_busy),
      .done      (span_done),
      .fail      (span_fail),
      .fail_index(span_index),
      .fail_reason(span_reason),
      .span_max  (span_max),
      .span_entry(span_entry),
      .figure_valid(entry_valid),
      .figure_entry(entry_index),
      .figure_start(entry_start),
      .figure_end(entry_end),
      .figure_behind(entry_behind),
      .figure_lines(entry_lines),
      .figure_fs(entry_fs),
      .figure_entry_step(entry_step)
  );

  // figures of each entry, formed while the walk goes on to the next
  hbf_ctl_figures #(
      .RATE_LIMIT_KHZ(RATE_LIMIT_KHZ)
  ) u_figures (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (entry_valid),
      .in_entry     (entry_index),
      .in_start     (entry_start),
      .in_end       (entry_end),
      .in_behind    (entry_behind),
      .in_lines     (entry_lines),
      .in_fs        (entry_fs),
      .in_entry_step(entry_step),
      .busy         (figures_busy),
      .we           (figure_we),
      .waddr        (figure_entry),
      .wdata        (figure_data)
  );

  assign busy = walk_busy || walk_done || span_busy || span_done || verdict_wait || done;

  // verdict
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_length <= '0;
      done <= 1'b0;
      verdict_wait <= 1'b0;
      accepted <= 1'b0;
      fail_index <= '0;
      fail_reason <= REASON_NONE;
    end else begin
      done <= 1'b0;
      if (start && !busy) begin
        walk_length <= length;
      end

      // the verdict waits for the figures of the last entry
      if ((span_done || verdict_wait) && !figures_busy && !figure_we) begin
        verdict_wait <= 1'b0;
        done <= 1'b1;
      end else if (span_done) begin
        verdict_wait <= 1'b1;
      end
      if (span_done) begin
        if (span_fail) begin
          accepted <= 1'b0;
          fail_index <= span_index;
          fail_reason <= span_reason;
        end else begin
          accepted <= walk_accepted;
          fail_index <= walk_index;
          fail_reason <= walk_reason;
        end
      end
    end
  end

endmodule
