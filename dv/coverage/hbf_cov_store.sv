module hbf_cov_store
  import hbf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [GROUPS-1:0] req_valid,
    input logic [GROUPS-1:0][LANES-1:0] req_enable,
    input row_t [GROUPS-1:0][LANES-1:0] req_row,
    input logic [GROUPS-1:0][LANES-1:0] rsp_valid,
    input ring_status_e [GROUPS-1:0][LANES-1:0] rsp_status
);

  localparam logic [BANK_ADDR_W-1:0] LAST_WORD = BANK_ADDR_W'(BANK_WORDS - 1);
  localparam logic [BLOCK_ROW_W-1:0] LAST_START = BLOCK_ROW_W'(BLOCK_ROWS - TAPS);
  localparam int unsigned RESPONSE_LAT = 2;

  // A window crosses the wrap when it starts in the last bank word and
  // ends in word 0. The word of a row is its block index because the
  // block counter and the committed row start together at reset.
  logic [GROUPS-1:0][LANES-1:0] crossing;
  logic [GROUPS-1:0][LANES-1:0] crossing_q[RESPONSE_LAT];
  logic [GROUPS-1:0][LANES-1:0] crossing_ok;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int l = 0; l < LANES; l++) begin
        crossing[g][l] = req_valid[g] && req_enable[g][l] &&
            req_row[g][l][BLOCK_ROW_W+:BANK_ADDR_W] == LAST_WORD &&
            req_row[g][l][BLOCK_ROW_W-1:0] > LAST_START;
        crossing_ok[g][l] = crossing_q[RESPONSE_LAT-1][g][l] && rsp_valid[g][l] &&
            rsp_status[g][l] == RING_OK;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < RESPONSE_LAT; i++) begin
        crossing_q[i] <= '0;
      end
    end else begin
      crossing_q[0] <= crossing;
      for (int i = 1; i < RESPONSE_LAT; i++) begin
        crossing_q[i] <= crossing_q[i-1];
      end
    end
  end

  c_window_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) |crossing_ok);

endmodule
