module hbf_ingress_batch
  import hbf_pkg::*;
  import hbf_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // rows from the fifo heads
    input  logic                                 row_valid,
    input  logic    [      PORTS-1:0]            row_present,
    input  logic    [BLOCK_ROW_W-1:0]            row_slot,
    input  sample_t [      PORTS-1:0][LANES-1:0] row_raw,
    output logic                                 batch_room,

    // configuration
    input  logic   [            1:0] pattern_mode,
    input  logic   [   SAMPLE_W-1:0] pattern_word,
    input  logic   [   CHANNELS-1:0] chan_mask,
    input  logic                     tbl_valid,
    input  table_e                   tbl_id,
    input  logic   [TBL_INDEX_W-1:0] tbl_index,
    input  logic   [   SAMPLE_W-1:0] tbl_data,
    output logic   [   CHANNELS-1:0] pattern_error,

    // block buffer and batch to the store
    input  logic                                   take,
    output logic    [      BANK_W:0]               count,
    output row_t                                   first_row,
    output sample_t [BLOCK_ROWS-1:0][CHANNELS-1:0] data
);

  localparam logic [1:0] PATTERN_OFF = 2'd0;
  localparam logic [1:0] PATTERN_RAMP = 2'd1;
  localparam logic [1:0] PATTERN_TOGGLE = 2'd2;
  localparam logic [1:0] PATTERN_FIXED = 2'd3;

  logic stage_valid;
  logic [BLOCK_ROW_W-1:0] stage_slot;
  logic [PORTS-1:0] stage_present;
  sample_t [PORTS-1:0][LANES-1:0] stage_raw;

  sample_t [CHANNELS-1:0] offset;
  sample_t expected[CHANNELS];
  logic seeded[CHANNELS];
  logic [1:0] mode_seen;
  logic mode_changed;

  sample_t [CHANNELS-1:0] value;
  sample_t [CHANNELS-1:0] expected_next;
  logic [CHANNELS-1:0] mismatch;
  logic [CHANNELS-1:0] present;

  logic [BANK_W:0] count_kept;

  // pipeline stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= row_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid) begin
      stage_slot <= row_slot;
      stage_present <= row_present;
      stage_raw <= row_raw;
    end
  end

  // offset table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset <= '0;
    end else if (tbl_valid && (tbl_id == TBL_OFFSET) && (tbl_index < TBL_INDEX_W'(CHANNELS))) begin
      offset[tbl_index[CHAN_W-1:0]] <= tbl_data;
    end
  end

  assign mode_changed = (pattern_mode != mode_seen);

  // pattern check, offset and mask per channel
  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_channel
    localparam int unsigned PORT = ch / LANES;
    localparam int unsigned LANE = ch % LANES;

    sample_t raw;
    logic seed;
    logic signed [SAMPLE_W:0] difference;

    assign raw = stage_raw[PORT][LANE];
    assign present[ch] = stage_valid && stage_present[PORT];
    assign seed = !seeded[ch] || mode_changed;
    assign difference = {raw[SAMPLE_W-1], raw} - {offset[ch][SAMPLE_W-1], offset[ch]};
    assign value[ch] = (!stage_present[PORT] || chan_mask[ch]) ? '0 : sat_sample(difference);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        seeded[ch]   <= 1'b0;
        expected[ch] <= '0;
      end else if (present[ch]) begin
        seeded[ch]   <= 1'b1;
        expected[ch] <= expected_next[ch];
      end else if (stage_valid || mode_changed) begin
        seeded[ch] <= 1'b0;
      end
    end

    always_comb begin
      mismatch[ch] = 1'b0;
      expected_next[ch] = expected[ch];
      unique case (pattern_mode)
        PATTERN_RAMP: begin
          mismatch[ch] = !seed && (raw != expected[ch]);
          expected_next[ch] = (seed ? raw : expected[ch]) + 1'b1;
        end
        PATTERN_TOGGLE: begin
          mismatch[ch] = seed ? ((raw != pattern_word) && (raw != ~pattern_word)) : (raw != expected[ch]);
          expected_next[ch] = seed ? ~raw : ~expected[ch];
        end
        PATTERN_FIXED: begin
          mismatch[ch] = (raw != pattern_word);
        end
        default: begin
          mismatch[ch] = 1'b0;
        end
      endcase
    end
  end

  // pattern state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_seen <= PATTERN_OFF;
      pattern_error <= '0;
    end else begin
      mode_seen <= pattern_mode;
      pattern_error <= present & mismatch;
    end
  end

  // batch count and block buffer
  // a row replaces the one 16 rows older, which is no longer needed to
  // complete a word because the batch never holds more than 8 rows
  assign count_kept = take ? '0 : count;
  assign batch_room = ({1'b0, count_kept} + stage_valid) < (BANK_W + 2)'(BATCH_ROWS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      first_row <= '0;
    end else begin
      count <= count_kept + stage_valid;
      if (take) begin
        first_row <= first_row + ROW_W'(count);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < BLOCK_ROWS; slot++) begin
      if (stage_valid && (stage_slot == BLOCK_ROW_W'(slot))) begin
        data[slot] <= value;
      end
    end
  end

endmodule
