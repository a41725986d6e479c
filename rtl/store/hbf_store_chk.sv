module hbf_store_chk
  import hbf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ring_write,
    input logic write_now,

    input logic            take,
    input logic [BANK_W:0] count,
    input row_t            first_row,
    input row_t            committed_row,

    input logic         [GROUPS-1:0]                      req_valid,
    input logic         [GROUPS-1:0][LANES-1:0]           req_enable,
    input row_t         [GROUPS-1:0][LANES-1:0]           req_row,
    input logic         [GROUPS-1:0][LANES-1:0]           rsp_valid,
    input ring_status_e [GROUPS-1:0][LANES-1:0]           rsp_status,
    input sample_t      [GROUPS-1:0][LANES-1:0][TAPS-1:0] rsp_data
);

  localparam int unsigned STORE_LAT = RING_RSP_LAT - 2;

  row_t rows_taken;
  int unsigned rows_held;

  // own view of the ring contents
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows_taken <= '0;
      rows_held  <= 0;
    end else if (take) begin
      rows_taken <= rows_taken + ROW_W'(count);
      rows_held  <= (rows_held + 32'(count) > RING_DEPTH) ? RING_DEPTH : rows_held + 32'(count);
    end
  end

  // schedule
  a_request_after_read_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid != '0 |-> !$past(ring_write));

  a_write_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) write_now |-> $past(req_valid, 1) == '0);

  a_take_in_write_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) take == ring_write);

  // batches
  a_batch_limit :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> count <= (BANK_W + 1)'(BANKS));

  a_batch_continues :
  assert property (@(posedge clk) disable iff (!rst_n) take && count != '0 |-> first_row == rows_taken);

  a_committed :
  assert property (@(posedge clk) disable iff (!rst_n) committed_row == rows_taken);

  // every window answered ok lies inside the ring, and its taps on rows not
  // written since reset are zero
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      logic held_window;
      logic [STORE_LAT-1:0] held_later;
      logic [STORE_LAT-1:0] asked_later;
      logic [TAPS-1:0] unwritten;
      logic [STORE_LAT-1:0][TAPS-1:0] unwritten_later;
      logic unwritten_read;
      int signed first_age;
      int signed last_age;

      assign first_age = int'($signed(rows_taken - req_row[g][l]));
      assign last_age = first_age - (TAPS - 1);
      assign held_window = (last_age >= 1) && (first_age <= int'(RING_DEPTH));

      for (genvar i = 0; i < TAPS; i++) begin : g_tap
        assign unwritten[i] = (first_age - i > int'(rows_held));
      end

      always_comb begin
        unwritten_read = 1'b0;
        for (int i = 0; i < TAPS; i++) begin
          if (unwritten_later[STORE_LAT-1][i] && (rsp_data[g][l][i] != '0)) begin
            unwritten_read = 1'b1;
          end
        end
      end

      a_unwritten_zero :
      assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[g][l] && (rsp_status[g][l] == RING_OK) |-> !unwritten_read);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          held_later <= '0;
          asked_later <= '0;
          unwritten_later <= '0;
        end else begin
          unwritten_later <= {unwritten_later[STORE_LAT-2:0], unwritten};
          held_later <= {held_later[STORE_LAT-2:0], held_window};
          asked_later <= {asked_later[STORE_LAT-2:0], req_valid[g] && req_enable[g][l]};
        end
      end

      a_read_inside :
      assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[g][l] && (rsp_status[g][l] == RING_OK) |-> held_later[STORE_LAT-1]);

      a_response_latency :
      assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[g][l] == asked_later[STORE_LAT-1]);
    end
  end

endmodule
