module hbf_store_chk
  import hbf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ring_write,

    input logic take,
    input logic [BANK_W:0] count,
    input row_t first_row,
    input row_t committed_row,
    input logic [GROUPS-1:0][BANKS-1:0] write_bank,
    input logic [GROUPS-1:0][BANKS-1:0] write_upper,
    input logic [GROUPS-1:0][BANK_ADDR_W-1:0] write_word,
    input logic [GROUPS-1:0][BANK_ADDR_W-1:0] write_word_next,

    input logic         [GROUPS-1:0]                      req_valid,
    input logic         [GROUPS-1:0][LANES-1:0]           req_enable,
    input row_t         [GROUPS-1:0][LANES-1:0]           req_row,
    input logic         [GROUPS-1:0][LANES-1:0]           rsp_valid,
    input ring_status_e [GROUPS-1:0][LANES-1:0]           rsp_status,
    input sample_t      [GROUPS-1:0][LANES-1:0][TAPS-1:0] rsp_data
);

  localparam int unsigned STORE_LAT = RING_RSP_LAT - 2;

  row_t rows_taken;
  int signed rows_since_reset;
  int unsigned rows_held;

  // row numbers held in every half-word of each group, as the writes left them
  int signed held_row[GROUPS][BANKS][BANK_WORDS][WORD_SAMPLES];

  // own view of the ring contents
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows_taken <= '0;
      rows_since_reset <= 0;
      rows_held <= 0;
    end else if (take) begin
      rows_taken <= rows_taken + ROW_W'(count);
      rows_since_reset <= rows_since_reset + int'(count);
      rows_held <= (rows_held + 32'(count) > RING_DEPTH) ? RING_DEPTH : rows_held + 32'(count);
    end
  end

  // Slot s of the block buffer holds the newest row that is s modulo 16. A
  // slot not yet filled since reset holds no row.
  function automatic int signed slot_row(input int unsigned slot);
    int signed newest;
    newest = rows_since_reset + int'(count) - 1;
    return newest - ((newest - int'(slot)) & (BLOCK_ROWS - 1));
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int b = 0; b < BANKS; b++) begin
          for (int w = 0; w < BANK_WORDS; w++) begin
            for (int h = 0; h < WORD_SAMPLES; h++) begin
              held_row[g][b][w][h] <= -1;
            end
          end
        end
      end
    end else if (take) begin
      for (int g = 0; g < GROUPS; g++) begin
        for (int b = 0; b < BANKS; b++) begin
          if (write_bank[g][b]) begin
            for (int h = 0; h < WORD_SAMPLES; h++) begin
              if (write_upper[g][b]) begin
                held_row[g][b][write_word_next[g]][h] <= slot_row(h * BANKS + b);
              end else begin
                held_row[g][b][write_word[g]][h] <= slot_row(h * BANKS + b);
              end
            end
          end
        end
      end
    end
  end

  // out_of_reset[i] is set when the last i + 1 cycles were out of reset. A
  // reset clears the write slot in flight, so a look-back into reset finds none.
  logic [1:0] out_of_reset;

  hbf_reset_history #(
      .CYCLES(2)
  ) u_reset_history (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_of_reset(out_of_reset)
  );

  // schedule
  a_request_after_read_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid != '0 |-> !(out_of_reset[0] && $past(ring_write)));

  a_write_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> out_of_reset[0] && $past(req_valid) == '0);

  a_take_in_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      take == (out_of_reset[1] && $past(ring_write, 2)));

  // batches
  a_batch_limit :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> count <= (BANK_W + 1)'(BATCH_ROWS));

  a_batch_continues :
  assert property (@(posedge clk) disable iff (!rst_n) take && count != '0 |-> first_row == rows_taken);

  a_committed :
  assert property (@(posedge clk) disable iff (!rst_n) committed_row == rows_taken);

  for (genvar g = 0; g < GROUPS; g++) begin : g_batch
    a_batch_written :
    assert property (@(posedge clk) disable iff (!rst_n) take |-> $countones(
        write_bank[g]
    ) == int'(count));
  end

  // Every window answered ok lies inside the ring, every tap written since
  // reset is read from the half-word that holds its row after any write of
  // the request cycle, and the other taps are zero.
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
      int signed asked_row;
      logic misplaced;
      logic misplaced_later;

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

      always_ff @(posedge clk) begin
        asked_row <= rows_since_reset - first_age;
      end

      // placement, one cycle after the request, when the banks are read
      always_comb begin
        misplaced = 1'b0;
        for (int i = 0; i < TAPS; i++) begin
          int signed tap_row;
          tap_row = asked_row + i;
          if (held_later[0] && !unwritten_later[0][i] && (tap_row >= 0)) begin
            if (held_row[g][tap_row%BANKS][(tap_row/BLOCK_ROWS)%BANK_WORDS][(tap_row/BANKS)%WORD_SAMPLES] != tap_row) begin
              misplaced = 1'b1;
            end
          end
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          held_later <= '0;
          asked_later <= '0;
          unwritten_later <= '0;
          misplaced_later <= 1'b0;
        end else begin
          unwritten_later <= {unwritten_later[STORE_LAT-2:0], unwritten};
          held_later <= {held_later[STORE_LAT-2:0], held_window};
          asked_later <= {asked_later[STORE_LAT-2:0], req_valid[g] && req_enable[g][l]};
          misplaced_later <= misplaced;
        end
      end

      a_unwritten_zero :
      assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[g][l] && (rsp_status[g][l] == RING_OK) |-> !unwritten_read);

      a_read_inside :
      assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[g][l] && (rsp_status[g][l] == RING_OK) |-> held_later[STORE_LAT-1]);

      a_rows_in_place :
      assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[g][l] && (rsp_status[g][l] == RING_OK) |-> !misplaced_later);

      a_response_latency :
      assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[g][l] == asked_later[STORE_LAT-1]);
    end
  end

endmodule
