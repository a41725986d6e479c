module hbf_tb_store;

  timeunit 1ps; timeprecision 1ps;

  import hbf_pkg::*;

  // built at 4 groups, 4 engines and 72-word banks (see tb.f) to keep the
  // build short, the full size runs in the top-level tests
  localparam int unsigned CYCLES = 60000;
  localparam int unsigned RESET_AT = 40000;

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

  function automatic ring_status_e status_of(input int signed row, input bit limit_valid,
                                             input int signed limit);
    int signed distance;
    distance = committed - row;
    if (limit_valid && (row + 7 >= limit)) return RING_DATA_END;
    if (distance > int'(RING_DEPTH)) return RING_OVERWRITTEN;
    if (distance < 8) return RING_UNWRITTEN;
    return RING_OK;
  endfunction

  initial begin
    clk = 1'b0;
    forever #1500 clk = ~clk;
  end

  // batches, the way the ingress offers them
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
        committed = committed + int'(rows.count);
        held = (held + int'(rows.count) > RING_DEPTH) ? RING_DEPTH : held + int'(rows.count);
        rows.first_row <= rows.first_row + ROW_W'(rows.count);
      end
      if (kept < BANKS && ($urandom % 100 < row_percent)) begin
        for (int ch = 0; ch < CHANNELS; ch++) begin
          rows.data[next_row%BANKS][ch] <= sample_of(next_row, ch);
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
    end
    cycle++;
  end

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
        limit = committed - int'($urandom % 64);
        engine_ring.req_valid[e] = 1'b1;
        engine_ring.req_limit_valid[e] = limit_valid;
        engine_ring.req_limit[e] = row_t'(limit);
        for (int l = 0; l < LANES; l++) begin
          pick = $urandom % 100;
          if (pick < 60) begin
            row = committed - 8 - int'($urandom % (held > 8 ? held - 7 : 1));
          end else if (pick < 70) begin
            row = committed - 8 + int'($urandom % 3);
          end else if (pick < 74) begin
            row = committed - held - 8 + int'($urandom % 9);
          end else if (pick < 80) begin
            row = committed - RING_DEPTH - 1 + int'($urandom % 3);
          end else if (pick < 90) begin
            row = committed + 8 - int'($urandom % 48);
          end else begin
            row = committed - held - int'($urandom % 300);
          end
          channel = group * LANES + l;
          engine_ring.req_row[e][l] = row_t'(row);
          engine_ring.req_enable[e][l] = ($urandom % 100 < 85);
          if (engine_ring.req_enable[e][l]) begin
            pending.push_back('{due: cycle + RING_RSP_LAT, engine: e, lane: l, channel: channel,
                              row: row, distance: committed - row, held: held,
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
      if (item.status == RING_OK && ((item.row / 8) % BANK_WORDS == BANK_WORDS - 1) && (item.row % 8 != 0)) begin
        wrapped_windows++;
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
    foreach (seen[i]) seen[i] = 0;
    engine_ring.req_valid = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // rates from idle to full, then a reset under traffic
    while (cycle < CYCLES) begin
      @(posedge clk);
      if (cycle % 5000 == 0) begin
        row_percent = ($urandom % 3 == 0) ? 4 : 12 + $urandom % 10;
      end
      if (cycle == RESET_AT) begin
        rst_n <= 1'b0;
        @(posedge clk);
        @(posedge clk);
        era++;
        rst_n <= 1'b1;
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
    if (wrapped_windows == 0) $fatal(1, "no window crossed the ring wrap");
    if (across_zero == 0) $fatal(1, "no window straddled row 0 after a reset");
    if (depth_below == 0 || depth_at == 0 || depth_above == 0) begin
      $fatal(1, "ring depth boundary not reached");
    end
    $display("TEST PASSED");
    $finish;
  end

  // watchdog
  initial begin
    repeat (CYCLES + 20000) @(posedge clk);
    $fatal(1, "watchdog: store test did not finish");
  end

endmodule
