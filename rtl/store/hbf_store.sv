module hbf_store
  import hbf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hbf_sched_if.ring     sched,
    hbf_row_if.store      row,
    hbf_ring_if.responder ring
);

  localparam int unsigned DIST_W = BANK_ADDR_W + 1;
  localparam int unsigned FILL_W = $clog2(RING_DEPTH + 1);
  localparam int unsigned BLANK_W = $clog2(TAPS + 1);
  localparam int unsigned BANK_DATA_W = WORD_SAMPLES * SAMPLE_W;
  localparam logic [BANK_ADDR_W-1:0] LAST_WORD = BANK_ADDR_W'(BANK_WORDS - 1);

  logic [GROUPS-1:0][BANKS-1:0] write_bank;
  logic [GROUPS-1:0][BANKS-1:0] write_upper;
  logic [GROUPS-1:0][BANK_ADDR_W-1:0] write_word;
  logic [GROUPS-1:0][BANK_ADDR_W-1:0] write_word_next;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    row_t committed;
    logic [BANK_ADDR_W-1:0] block;
    logic [BANK_ADDR_W-1:0] block_next;
    logic [FILL_W-1:0] filled;
    logic [FILL_W:0] filled_sum;
    logic [BLOCK_ROW_W:0] batch_end;
    logic write_wait;
    logic take;
    logic [BANKS-1:0] write_wrapped;
    logic [BANK_ADDR_W-1:0] read_block;

    // write slot
    // The ring write cycle sends no request, so the banks have no read two
    // cycles later. Every group keeps its own copy of the write slot and of
    // the ring state, so that no register drives the banks of more than one
    // group at 3.0 ns. The keep attribute stops synthesis from merging the
    // copies.
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_wait <= 1'b0;
        take <= 1'b0;
      end else begin
        write_wait <= sched.ring_write;
        take <= write_wait;
      end
    end

    // batch commit
    assign block_next = (block == LAST_WORD) ? '0 : block + 1'b1;
    assign batch_end  = {1'b0, committed[BLOCK_ROW_W-1:0]} + (BLOCK_ROW_W + 1)'(row.count);
    assign filled_sum = {1'b0, filled} + (FILL_W + 1)'(row.count);

    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        committed <= '0;
        block <= '0;
        filled <= '0;
      end else if (take) begin
        committed <= committed + ROW_W'(row.count);
        filled <= (filled_sum > (FILL_W + 1)'(RING_DEPTH)) ? FILL_W'(RING_DEPTH) : filled_sum[FILL_W-1:0];
        if (batch_end[BLOCK_ROW_W]) begin
          block <= block_next;
        end
      end
    end

    // block counter as seen by the requests of this cycle
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_block <= '0;
      end else begin
        read_block <= block;
      end
    end

    if (g == 0) begin : g_ports
      assign row.take = take;
      assign ring.committed_row = committed;
    end

    // bank b takes the batch row (b - W) mod 8 rows after W if the batch is
    // that long. that row is in the next block when W is in a high half and b
    // lies below W mod 8.
    assign write_wrapped = ~({BANKS{1'b1}} << committed[BANK_W-1:0]);
    assign write_word[g] = block;
    assign write_word_next[g] = block_next;

    always_comb begin
      for (int b = 0; b < BANKS; b++) begin
        write_bank[g][b]  = ({1'b0, BANK_W'(b) - committed[BANK_W-1:0]} < row.count);
        write_upper[g][b] = committed[BANK_W] && write_wrapped[b];
      end
    end

    for (genvar l = 0; l < LANES; l++) begin : g_lane
      localparam int unsigned CH = g * LANES + l;

      row_t request_row;
      row_t distance;
      row_t limit_gap;
      logic [FILL_W:0] excess;
      logic [BLANK_W-1:0] blank;
      logic [DIST_W-1:0] block_distance;
      ring_status_e status;

      logic first_read;
      logic first_valid;
      ring_status_e first_status;
      logic [BLANK_W-1:0] first_blank;
      logic [BANK_W-1:0] first_bank;
      logic first_half;
      logic [DIST_W-1:0] first_distance;

      logic signed [DIST_W:0] word_low;
      logic signed [DIST_W:0] word_high;
      logic [BANK_ADDR_W-1:0] addr_low;
      logic [BANK_ADDR_W-1:0] addr_high;
      logic [BANKS-1:0] wrapped_banks;

      logic lane_take;
      logic [BANK_ADDR_W-1:0] low_word;
      logic [BANK_ADDR_W-1:0] high_word;

      logic second_read;
      logic second_valid;
      ring_status_e second_status;
      logic [BLANK_W-1:0] second_blank;
      logic [BANK_W-1:0] second_bank;

      sample_t [BANKS-1:0] bank_data;

      // window status
      assign request_row = ring.req_row[g][l];
      assign distance = committed - request_row;
      assign limit_gap = ring.req_limit[g] - request_row;
      assign block_distance = committed[BLOCK_ROW_W+:DIST_W] - request_row[BLOCK_ROW_W+:DIST_W];
      assign excess = distance[FILL_W:0] - {1'b0, filled};

      always_comb begin
        if (ring.req_limit_valid[g] && ($signed(limit_gap) <= $signed(ROW_W'(TAPS - 1)))) begin
          status = RING_DATA_END;
        end else if ($signed(distance) > $signed(ROW_W'(RING_DEPTH))) begin
          status = RING_OVERWRITTEN;
        end else if ($signed(distance) < $signed(ROW_W'(TAPS))) begin
          status = RING_UNWRITTEN;
        end else begin
          status = RING_OK;
        end
      end

      // Taps below D - V were never written since reset. Only the low bits of
      // the distance are used, because the count matters only in an ok window,
      // where D - V lies within the ring depth either way.
      always_comb begin
        if ($signed(excess) <= 0) begin
          blank = '0;
        end else if ($signed(excess) >= $signed((FILL_W + 1)'(TAPS))) begin
          blank = BLANK_W'(TAPS);
        end else begin
          blank = BLANK_W'(excess);
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          first_valid <= 1'b0;
          first_read  <= 1'b0;
        end else begin
          first_valid <= ring.req_valid[g] && ring.req_enable[g][l];
          first_read  <= ring.req_valid[g] && ring.req_enable[g][l] && (status == RING_OK);
        end
      end

      always_ff @(posedge clk) begin
        first_status <= status;
        first_blank <= blank;
        first_bank <= request_row[BANK_W-1:0];
        first_half <= request_row[BANK_W];
        first_distance <= block_distance;
      end

      // word addresses of the window's block and the next one
      assign word_low = $signed({2'b00, read_block}) - $signed({1'b0, first_distance});
      assign word_high = $signed(
          {2'b00, read_block}
      ) - $signed(
          {1'b0, first_distance}
      ) + $signed(
          (DIST_W + 1)'(1)
      );
      assign addr_low = (word_low < 0) ? BANK_ADDR_W'(word_low + $signed(
          (DIST_W + 1)'(BANK_WORDS)
      )) : BANK_ADDR_W'(word_low);
      assign addr_high = (word_high < 0) ? BANK_ADDR_W'(word_high + $signed(
          (DIST_W + 1)'(BANK_WORDS)
      )) : BANK_ADDR_W'(word_high);

      // banks below the window's first bank hold its later taps, in the other
      // half of the word, which is the next word when the window starts in a
      // high half
      assign wrapped_banks = ~({BANKS{1'b1}} << first_bank);

      // write slot of the lane
      // Each lane registers its own copy of the write slot, because one
      // register of the group cannot drive the write controls of 128 banks
      // at 3.0 ns. The keep attribute stops synthesis from merging the
      // copies.
      (* keep *)
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          lane_take <= 1'b0;
        end else begin
          lane_take <= write_wait;
        end
      end

      assign low_word  = lane_take ? write_word[g] : addr_low;
      assign high_word = lane_take ? write_word_next[g] : addr_high;

      for (genvar b = 0; b < BANKS; b++) begin : g_bank
        logic [BANK_W-1:0] bank_tap;
        logic below_first;
        logic bank_read;
        logic upper;
        logic enable;
        logic [BANK_ADDR_W-1:0] addr;
        sample_t [WORD_SAMPLES-1:0] word_write;
        sample_t [WORD_SAMPLES-1:0] word_read;
        logic read_half;

        assign bank_tap = BANK_W'(b) - first_bank;
        assign below_first = wrapped_banks[b];
        assign bank_read = first_read && ({1'b0, bank_tap} >= first_blank);
        assign upper = lane_take ? write_upper[g][b] : (below_first && first_half);
        assign enable = lane_take ? write_bank[g][b] : bank_read;
        assign addr = upper ? high_word : low_word;

        for (genvar h = 0; h < WORD_SAMPLES; h++) begin : g_half
          assign word_write[h] = row.data[h*BANKS+b][CH];
        end

        hbf_ram_1rw #(
            .WORDS(BANK_WORDS),
            .WIDTH(BANK_DATA_W)
        ) u_bank (
            .clk  (clk),
            .en   (enable),
            .we   (lane_take),
            .addr (addr),
            .wdata(word_write),
            .rdata(word_read)
        );

        always_ff @(posedge clk) begin
          read_half <= first_half ^ below_first;
        end

        assign bank_data[b] = word_read[read_half];
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          second_valid <= 1'b0;
          second_read  <= 1'b0;
        end else begin
          second_valid <= first_valid;
          second_read  <= first_read;
        end
      end

      always_ff @(posedge clk) begin
        second_status <= first_status;
        second_blank  <= first_blank;
        second_bank   <= first_bank;
      end

      // taps in row order
      assign ring.rsp_valid[g][l]  = second_valid;
      assign ring.rsp_status[g][l] = second_valid ? second_status : RING_OK;

      for (genvar i = 0; i < TAPS; i++) begin : g_tap
        logic [BANK_W-1:0] tap_bank;

        assign tap_bank = second_bank + BANK_W'(i);

        // a bank that skipped its read still shows an older word, so a blank
        // tap is masked here as well
        assign ring.rsp_data[g][l][i] = (second_read && (BLANK_W'(i) >= second_blank)) ? bank_data[tap_bank] : '0;
      end
    end
  end

endmodule
