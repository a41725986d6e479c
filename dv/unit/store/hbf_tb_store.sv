module hbf_tb_store;

  timeunit 1ps; timeprecision 1ps;

  import hbf_pkg::*;

  // built at 4 groups, 4 engines and 64-word banks (see tb.f) to keep the
  // build short, the full size runs in the top-level tests
  localparam int unsigned CYCLES = 60000;
  localparam int unsigned RESET_AT = 40000;
  localparam int unsigned SHORT_RESETS = 8;
  localparam int unsigned SWEEP_CYCLES = SHORT_RESETS * SUPER_CYCLES *
      (2 * SUPER_CYCLES + SHORT_RESETS);

  typedef struct {
    int unsigned due;
    int unsigned engine;
    int unsigned lane;
    int unsigned channel;
    int signed row;
    int signed distance;
    int signed held;
    ring_status_e status;
  } expect_t;

  logic clk;
  logic rst_n;

  hbf_sched_if sched ();
  hbf_row_if rows ();
  hbf_ring_if #(.N(GROUPS)) group_ring ();
  hbf_ring_if #(.N(ENGINES)) engine_ring ();

  int unsigned seed;
  int unsigned era;
  int unsigned cycle;
  int unsigned start_cycle;
  int signed committed;
  int signed held;
  int signed next_row;
  int unsigned row_percent;
  expect_t pending[$];
  int unsigned seen[4];
  int unsigned wrapped_windows;
  int unsigned checked_lanes;
  int unsigned partly_written;
  int unsigned across_zero;
  int unsigned depth_below;
  int unsigned depth_at;
  int unsigned depth_above;
  int unsigned depth_in_take;
  int unsigned just_written;
  int unsigned across_half;
  int unsigned across_word;
  int unsigned full_batches;
  bit take_seen[int unsigned];
  int unsigned reset_length;
  int unsigned slot_resets[SHORT_RESETS+1];

  hbf_timebase u_timebase (
      .clk  (clk),
      .rst_n(rst_n),
      .sched(sched.timebase)
  );

  hbf_store u_store (
      .clk  (clk),
      .rst_n(rst_n),
      .sched(sched.ring),
      .row  (rows.store),
      .ring (group_ring.responder)
  );

  hbf_xbar u_xbar (
      .clk   (clk),
      .rst_n (rst_n),
      .sched (sched.ring),
      .engine(engine_ring.responder),
      .group (group_ring.requester)
  );

  // sample of a row and channel, different in every era after a reset
  function automatic sample_t sample_of(input int signed row, input int unsigned channel);
    int unsigned mix;
    mix = (int'(row) * 32'h9E3779B1) ^ (channel * 32'h85EBCA77) ^ (era * 32'hC2B2AE3D) ^ seed;
    mix = mix ^ (mix >> 15);
    mix = mix * 32'h2C1B3C6D;
    mix = mix ^ (mix >> 12);
    return sample_t'(mix[SAMPLE_W-1:0]);
  endfunction

  // W and V as the store will see them in the request's cycle there, one
  // cycle after the engine side
  function automatic int signed committed_seen();
    return rows.take ? committed + int'(rows.count) : committed;
  endfunction

  function automatic int signed held_seen();
    int signed sum;
    sum = held + (rows.take ? int'(rows.count) : 0);
    return (sum > int'(RING_DEPTH)) ? int'(RING_DEPTH) : sum;
  endfunction

  function automatic ring_status_e status_of(input int signed row, input bit limit_valid,
                                             input int signed limit);
    int signed distance;
    distance = committed_seen() - row;
    if (limit_valid && (row + 7 >= limit)) return RING_DATA_END;
    if (distance > int'(RING_DEPTH)) return RING_OVERWRITTEN;
    if (distance < 8) return RING_UNWRITTEN;
    return RING_OK;
  endfunction

  initial begin
    clk = 1'b0;
    forever #1500 clk = ~clk;
  end

  // block buffer and batches, the way the ingress offers them
  always @(posedge clk) begin
    int unsigned kept;
    if (!rst_n) begin
      rows.count <= '0;
      rows.first_row <= '0;
      next_row = 0;
      committed = 0;
      held = 0;
    end else begin
      kept = rows.take ? 0 : int'(rows.count);
      if (rows.take) begin
        take_seen[cycle] = 1'b1;
        if (rows.count == (BANK_W + 1)'(BATCH_ROWS)) full_batches++;
        committed = committed + int'(rows.count);
        held = (held + int'(rows.count) > RING_DEPTH) ? RING_DEPTH : held + int'(rows.count);
        rows.first_row <= rows.first_row + ROW_W'(rows.count);
      end
      if (kept < BATCH_ROWS && ($urandom % 100 < row_percent)) begin
        for (int ch = 0; ch < CHANNELS; ch++) begin
          rows.data[next_row%BLOCK_ROWS][ch] <= sample_of(next_row, ch);
        end
        next_row++;
        kept++;
      end
      rows.count <= (BANK_W + 1)'(kept);
    end
  end

  // engine requests and response checks, both at the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      check_responses();
      issue_requests();
    end else begin
      engine_ring.req_valid <= '0;
      pending.delete();
      if (sched.ring_write) slot_resets[reset_length]++;
    end
    cycle++;
  end

  // rst_n low for the given number of cycles, called just after a rising edge
  task automatic pulse_reset(input int unsigned length);
    reset_length = length;
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    era++;
    rst_n <= 1'b1;
  endtask

  task automatic issue_requests();
    int signed row;
    int signed limit;
    bit limit_valid;
    int unsigned group;
    int unsigned channel;
    int unsigned pick;
    for (int e = 0; e < ENGINES; e++) begin
      engine_ring.req_valid[e]  = 1'b0;
      engine_ring.req_enable[e] = '0;
      if (sched.ring_read && ($urandom % 100 < 85)) begin
        group = (int'(sched.ring_k) + e) % GROUPS;
        limit_valid = ($urandom % 6 == 0);
        limit = committed_seen() - int'($urandom % 64);
        engine_ring.req_valid[e] = 1'b1;
        engine_ring.req_limit_valid[e] = limit_valid;
        engine_ring.req_limit[e] = row_t'(limit);
        for (int l = 0; l < LANES; l++) begin
          pick = $urandom % 100;
          if (pick < 60) begin
            row = committed_seen() - 8 - int'($urandom % (held_seen() > 8 ? held_seen() - 7 : 1));
          end else if (pick < 70) begin
            row = committed_seen() - 8 + int'($urandom % 3);
          end else if (pick < 74) begin
            row = committed_seen() - held_seen() - 8 + int'($urandom % 9);
          end else if (pick < 80) begin
            row = committed_seen() - RING_DEPTH - 1 + int'($urandom % 3);
          end else if (pick < 90) begin
            row = committed_seen() + 8 - int'($urandom % 48);
          end else begin
            row = committed_seen() - held_seen() - int'($urandom % 300);
          end
          channel = group * LANES + l;
          engine_ring.req_row[e][l] = row_t'(row);
          engine_ring.req_enable[e][l] = ($urandom % 100 < 85);
          if (engine_ring.req_enable[e][l]) begin
            pending.push_back('{due: cycle + RING_RSP_LAT, engine: e, lane: l, channel: channel,
                              row: row, distance: committed_seen() - row, held: held_seen(),
                              status: status_of(row, limit_valid, limit)});
          end
        end
      end
    end
  endtask

  task automatic check_responses();
    logic [ENGINES-1:0][LANES-1:0] expected_valid;
    expected_valid = '0;
    while (pending.size() > 0 && pending[0].due == cycle) begin
      expect_t item;
      sample_t want;
      sample_t got;
      int unsigned e;
      int unsigned l;
      int unsigned blank;
      item = pending.pop_front();
      e = item.engine;
      l = item.lane;
      expected_valid[e][l] = 1'b1;
      if (engine_ring.rsp_status[e][l] != item.status) begin
        $fatal(1, "cycle %0d engine %0d lane %0d row %0d: status %0d, expected %0d", cycle, e, l,
               item.row, engine_ring.rsp_status[e][l], item.status);
      end
      blank = 0;
      for (int i = 0; i < TAPS; i++) begin
        if (item.status != RING_OK || item.distance - i > item.held) begin
          want = '0;
          blank++;
        end else begin
          want = sample_of(item.row + i, item.channel);
        end
        got = engine_ring.rsp_data[e][l][i];
        if (got != want) begin
          $fatal(1, "cycle %0d engine %0d lane %0d row %0d tap %0d: %0d, expected %0d", cycle, e,
                 l, item.row, i, got, want);
        end
      end
      seen[item.status]++;
      checked_lanes++;
      if (item.status == RING_OK && blank > 0 && blank < TAPS) begin
        partly_written++;
        if (era > 0 && item.row < 0) across_zero++;
      end
      if (item.status != RING_DATA_END) begin
        if (item.distance == RING_DEPTH - 1) depth_below++;
        if (item.distance == RING_DEPTH) depth_at++;
        if (item.distance == RING_DEPTH + 1) depth_above++;
      end

      // cases of the bank organization
      if (item.status == RING_OK) begin
        int unsigned word;
        int unsigned offset;
        word   = (int'(row_t'(item.row)) / BLOCK_ROWS) % BANK_WORDS;
        offset = int'(row_t'(item.row)) % BLOCK_ROWS;
        if (word == BANK_WORDS - 1 && offset > BANKS) wrapped_windows++;
        if (offset > 0 && offset < BANKS) across_half++;
        if (offset > BANKS) across_word++;
        if (item.distance == TAPS) just_written++;
        if (item.distance == RING_DEPTH && take_seen.exists(item.due - 2)) begin
          depth_in_take++;
        end
      end
    end
    if (pending.size() > 0 && pending[0].due < cycle) begin
      $fatal(1, "cycle %0d: response queue out of step", cycle);
    end
    if (engine_ring.rsp_valid != expected_valid) begin
      $fatal(1, "cycle %0d: response valid %h, expected %h", cycle, engine_ring.rsp_valid,
             expected_valid);
    end
    if (engine_ring.committed_row != row_t'(committed)) begin
      $fatal(1, "cycle %0d: committed row %0d, expected %0d", cycle, engine_ring.committed_row,
             committed);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    era = 0;
    cycle = 0;
    row_percent = 12;
    wrapped_windows = 0;
    checked_lanes = 0;
    partly_written = 0;
    across_zero = 0;
    depth_below = 0;
    depth_at = 0;
    depth_above = 0;
    depth_in_take = 0;
    just_written = 0;
    across_half = 0;
    across_word = 0;
    full_batches = 0;
    foreach (seen[i]) seen[i] = 0;
    foreach (slot_resets[i]) slot_resets[i] = 0;
    engine_ring.req_valid = '0;

    // One- and two-cycle resets that meet the write slot, with no rows
    // offered. The ring counter leaves reset 19 cycles before its write slot.
    row_percent = 0;
    for (int unsigned length = 1; length <= 2; length++) begin
      pulse_reset(SHORT_RESETS);
      repeat (19) @(posedge clk);
      pulse_reset(length);
      repeat (2 * SUPER_CYCLES) @(posedge clk);
    end

    // resets of 1 to 8 cycles at every phase of the super-frame, under traffic
    for (int unsigned length = 1; length <= SHORT_RESETS; length++) begin
      for (int unsigned phase = 0; phase < SUPER_CYCLES; phase++) begin
        row_percent = (phase % 3 == 0) ? 100 : 12 + $urandom % 30;
        repeat (SUPER_CYCLES + phase) @(posedge clk);
        pulse_reset(length);
      end
    end
    for (int unsigned length = 1; length <= SHORT_RESETS; length++) begin
      $display("resets of %0d cycles that met the write slot: %0d", length,
               slot_resets[length]);
      if (slot_resets[length] == 0) $fatal(1, "no reset of %0d cycles met the write slot", length);
    end
    start_cycle = cycle;

    // rates from idle to full, then a reset under traffic
    while (cycle - start_cycle < CYCLES) begin
      @(posedge clk);
      if ((cycle - start_cycle) % 5000 == 0) begin
        case ($urandom % 4)
          0: row_percent = 4;
          1: row_percent = 100;
          default: row_percent = 12 + $urandom % 10;
        endcase
      end
      if (cycle - start_cycle == RESET_AT) begin
        pulse_reset(2);
      end
    end

    $display("checked %0d lanes: ok %0d, unwritten %0d, overwritten %0d, data end %0d, wrapped %0d",
             checked_lanes, seen[RING_OK], seen[RING_UNWRITTEN], seen[RING_OVERWRITTEN],
             seen[RING_DATA_END], wrapped_windows);
    foreach (seen[i]) begin
      if (seen[i] == 0) $fatal(1, "status %0d never seen", i);
    end
    $display("partly written %0d, across row 0 after reset %0d, depth -1/0/+1: %0d %0d %0d",
             partly_written, across_zero, depth_below, depth_at, depth_above);
    $display(
        "just written %0d, across halves %0d, across words %0d, at depth in a take %0d, full batches %0d",
        just_written, across_half, across_word, depth_in_take, full_batches);
    if (wrapped_windows == 0) $fatal(1, "no window crossed the ring wrap");
    if (just_written == 0) $fatal(1, "no window was read just after its last row was written");
    if (across_half == 0 || across_word == 0) $fatal(1, "no window crossed a half or a word");
    if (depth_in_take == 0) $fatal(1, "no window at the ring depth was read in a take cycle");
    if (full_batches == 0) $fatal(1, "no batch of eight rows was taken");
    if (across_zero == 0) $fatal(1, "no window straddled row 0 after a reset");
    if (depth_below == 0 || depth_at == 0 || depth_above == 0) begin
      $fatal(1, "ring depth boundary not reached");
    end
    $display("TEST PASSED");
    $finish;
  end

  // watchdog
  initial begin
    repeat (SWEEP_CYCLES + CYCLES + 20000) @(posedge clk);
    $fatal(1, "watchdog: store test did not finish");
  end

endmodule
