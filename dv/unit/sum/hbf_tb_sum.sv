module hbf_tb_sum;

  import hbf_pkg::*;

  localparam int unsigned EVENTS = 24;
  localparam int unsigned RESET_EVENTS = 6;
  localparam int unsigned AFTER_EVENTS = 6;
  localparam int unsigned TOTAL_EVENTS = EVENTS + RESET_EVENTS + AFTER_EVENTS;
  localparam int unsigned SERVED_EVENTS = CONTEXTS;
  localparam int unsigned LATE_EVENTS = 4;
  localparam int unsigned ALL_EVENTS = TOTAL_EVENTS + SERVED_EVENTS + LATE_EVENTS;
  localparam int unsigned HOLD_CYCLES = 1500;
  localparam int unsigned DIRECTED_BOUND = 20_000;
  localparam int unsigned MAX_SAMPLES = 20;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned RATE_EVENT = 2;
  localparam real MIN_RATE = 0.98;
  localparam int LATENCY = 7;
  localparam int EMPTY_FIRST = 9;
  localparam int MAX_RELEASE_DELAY = 300;

  typedef struct {
    int lines;
    bit skipped;
    int shift;
    bit invalid;
    int len[MAX_LINES];
    bit tag_end[MAX_LINES];
    int mode;
    int ctx;
    int hold;
  } event_t;

  typedef struct {
    strm_kind_e kind;
    int event_index;
    int ctx;
    int line;
    int depth;
    line_flags_t flags;
  } expect_t;

  logic clk;
  logic rst_n;
  int unsigned seed;
  longint cycle;

  hbf_ctl_if ctl_bus ();
  hbf_prod_if #(.N(ENGINES)) prod_bus ();
  hbf_strm_if strm_bus ();

  hbf_sum u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl_bus.sum),
      .prod (prod_bus.sum),
      .strm (strm_bus.source)
  );

  event_t events[ALL_EVENTS];
  line_flags_t frame_flags[ALL_EVENTS][MAX_LINES][MAX_SAMPLES+1];
  rf_t expect_rf[ALL_EVENTS][MAX_LINES][MAX_SAMPLES];
  bit expect_rf_set[ALL_EVENTS][MAX_LINES][MAX_SAMPLES];
  expect_t expect_queue[$];
  int ctx_event[CONTEXTS];
  logic [CONTEXTS-1:0] ctx_allocated;
  event_cfg_t ctx_cfg[CONTEXTS];
  ctx_run_t ctx_run[CONTEXTS];
  bit release_request[CONTEXTS];
  longint release_cycle[CONTEXTS];
  int ready_percent;
  int words_checked;
  int samples_checked;
  int saturated;
  int events_done;
  int run_id;
  int run_first;
  int run_last;
  int epoch;
  int next_ctx;
  longint rate_first;
  longint rate_last;
  int rate_words;


  // clock, reset and watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d events done, %0d words left", events_done, expect_queue.size());
    end
  end

  // latency of the first sample after a reset
  longint first_last;
  longint first_sample;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_last   <= -1;
      first_sample <= -1;
    end else begin
      if (prod_bus.valid[0] && prod_bus.last[0] && first_last < 0) first_last <= cycle;
      if (strm_bus.valid && strm_bus.data.kind == STRM_SAMPLE && first_sample < 0)
        first_sample <= cycle;
    end
  end

  // reference: exact sum, round half up, saturate
  function automatic rf_t reference_rf(input longint acc, input int shift);
    longint value;
    value = (shift == 0) ? acc : ((acc + (longint'(1) << (shift - 1))) >>> shift);
    if (value > 64'sd8388607) begin
      return 24'h7fffff;
    end
    if (value < -64'sd8388608) begin
      return 24'h800000;
    end
    return rf_t'(value);
  endfunction

  function automatic prod_t random_product(input int mode);
    unique case (mode)
      0: return prod_t'($signed($urandom_range(0, 2 ** 21 - 1)) - 2 ** 20);
      1: return prod_t'($urandom);
      2: return ($urandom_range(0, 1) == 1) ? 32'sh7fffffff : 32'sh80000000;
      default: return prod_t'($signed($urandom_range(0, 255)) - 128);
    endcase
  endfunction

  // events and the stream they must give; the merge takes contexts in cyclic
  // order, so each event goes to the context after the previous one
  task automatic build_events(input int first_event, input int last_event);
    for (int i = first_event; i < last_event; i++) begin
      events[i].ctx = next_ctx;
      next_ctx = (next_ctx + 1) % CONTEXTS;
      events[i].hold = -1;
      events[i].lines = ($urandom_range(0, 7) == 0) ? 0 : $urandom_range(1, MAX_LINES);
      events[i].skipped = ($urandom_range(0, 9) == 0);
      events[i].shift = $urandom_range(0, 24);
      events[i].invalid = ($urandom_range(0, 5) == 0);
      events[i].mode = $urandom_range(0, 3);
      for (int l = 0; l < MAX_LINES; l++) begin
        int full;
        full = $urandom_range(1, MAX_SAMPLES);
        events[i].len[l] = ($urandom_range(0, 3) == 0) ? $urandom_range(0, MAX_SAMPLES) : full;
        events[i].tag_end[l] = (events[i].len[l] == 0) || ($urandom_range(0, 2) == 0);
        for (int n = 0; n <= MAX_SAMPLES; n++) begin
          frame_flags[i][l][n] = ($urandom_range(0, 15) == 0) ?
              line_flags_t'($urandom_range(1, 31)) : '0;
        end
      end

      // three empty events let the merge come back to a context that is not yet released
      if (i >= EMPTY_FIRST && i < EMPTY_FIRST + 3) begin
        events[i].lines = 0;
      end

      // the first event after the reset starts with a sample on line 0
      if (i == EVENTS + RESET_EVENTS) begin
        events[i].skipped = 1'b0;
        events[i].lines = MAX_LINES;
        events[i].len[0] = MAX_SAMPLES;
        events[i].tag_end[0] = 1'b0;
      end

      // full-rate event: every line, full length
      if (i == RATE_EVENT) begin
        events[i].lines   = MAX_LINES;
        events[i].skipped = 1'b0;
        for (int l = 0; l < MAX_LINES; l++) begin
          events[i].len[l] = MAX_SAMPLES;
          events[i].tag_end[l] = 1'b0;
        end
      end

      expect_event(i);
    end
  endtask

  function automatic void random_flags(input int i);
    for (int l = 0; l < MAX_LINES; l++) begin
      for (int n = 0; n <= MAX_SAMPLES; n++) begin
        frame_flags[i][l][n] = ($urandom_range(0, 15) == 0) ?
            line_flags_t'($urandom_range(1, 31)) : '0;
      end
    end
  endfunction

  function automatic void expect_event(input int i);
    int max_depth;
    expect_queue.push_back('{STRM_EVENT_START, i, events[i].ctx, 0, 0, '0});
    if (!events[i].skipped) begin
      max_depth = 0;
      for (int l = 0; l < events[i].lines; l++) begin
        if (events[i].len[l] + 1 > max_depth) max_depth = events[i].len[l] + 1;
      end
      for (int n = 0; n < max_depth; n++) begin
        for (int l = 0; l < events[i].lines; l++) begin
          line_flags_t line_or;
          line_or = '0;
          line_or.invalid = events[i].invalid;
          for (int k = 0; k <= n; k++) line_or |= frame_flags[i][l][k];
          if (n < events[i].len[l]) begin
            expect_queue.push_back('{STRM_SAMPLE, i, events[i].ctx, l, n, frame_flags[i][l][n]});
            if (!events[i].tag_end[l] && (n == events[i].len[l] - 1)) begin
              expect_queue.push_back('{STRM_LINE_END, i, events[i].ctx, l, n + 1, line_or});
            end
          end else if (events[i].tag_end[l] && (n == events[i].len[l])) begin
            expect_queue.push_back('{STRM_LINE_END, i, events[i].ctx, l, n, line_or});
          end
        end
      end
    end
    expect_queue.push_back('{STRM_EVENT_END, i, events[i].ctx, 0, 0, '0});
  endfunction

  // a directed event with every line of the same length
  function automatic void directed_event(input int i, input int lines, input int length,
                                         input bit skipped, input int hold);
    events[i].ctx = next_ctx;
    next_ctx = (next_ctx + 1) % CONTEXTS;
    events[i].lines = lines;
    events[i].skipped = skipped;
    events[i].shift = $urandom_range(0, 24);
    events[i].invalid = 1'b0;
    events[i].mode = 0;
    events[i].hold = hold;
    for (int l = 0; l < MAX_LINES; l++) begin
      events[i].len[l] = length;
      events[i].tag_end[l] = 1'b0;
    end
    random_flags(i);
    expect_event(i);
  endfunction

  task automatic wait_events(input int count, input string phase);
    longint limit;
    limit = cycle + DIRECTED_BOUND;
    while (events_done < count) begin
      @(posedge clk);
      if (cycle > limit) begin
        $fatal(1, "%s: %0d of %0d events streamed after %0d cycles", phase, events_done, count,
               DIRECTED_BOUND);
      end
    end
  endtask

  // contexts: allocate in order, release at the event end
  task automatic reset_contexts();
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_event[c] = -1;
      ctx_cfg[c] = '0;
      ctx_run[c] = '0;
      release_request[c] = 1'b0;
    end
    ctx_allocated = '0;
  endtask

  // context state changes on falling edges only, so the design never races the testbench
  task automatic run_contexts(input int first_event, input int last_event, input bit prompt);
    int run_epoch;
    run_epoch = epoch;
    for (int i = first_event; i < last_event; i++) begin
      int c;
      bit now;
      c   = events[i].ctx;
      now = prompt && (i == first_event);
      while (ctx_event[c] != -1) begin
        @(negedge clk);
        if (epoch != run_epoch) return;
      end
      if (now) begin
        @(negedge clk);
      end else begin
        repeat ($urandom_range(1, 6)) @(negedge clk);
        if (epoch != run_epoch) return;
      end
      ctx_cfg[c] = '0;
      ctx_cfg[c].lines = 6'(events[i].lines);
      ctx_cfg[c].rf_shift = SHIFT_W'(events[i].shift);
      ctx_run[c] = '0;
      ctx_run[c].invalid = events[i].invalid;
      ctx_run[c].skipped = events[i].skipped && now;
      ctx_run[c].triggered = !events[i].skipped && now;
      ctx_allocated[c] = 1'b1;
      ctx_event[c] = i;
      if (!now) begin
        repeat ($urandom_range(1, 30)) @(negedge clk);
        if (epoch != run_epoch) return;
        if (events[i].skipped) begin
          ctx_run[c].skipped = 1'b1;
        end else begin
          ctx_run[c].triggered = 1'b1;
        end
      end
    end
  endtask

  always @(negedge clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (release_request[c] && cycle >= release_cycle[c]) begin
        release_request[c] = 1'b0;
        ctx_allocated[c] = 1'b0;
        ctx_run[c] = '0;
        ctx_event[c] = -1;
      end
    end
  end

  assign ctl_bus.ctx_allocated = ctx_allocated;
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    assign ctl_bus.ctx_cfg[c] = ctx_cfg[c];
    assign ctl_bus.ctx_run[c] = ctx_run[c];
  end

  // engine models
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    logic valid;
    logic first;
    logic last;
    prod_t [LANES-1:0] lane;
    ctx_t ctx;
    logic [SLOT_W-1:0] slot;
    depth_t depth;
    logic line_end;
    logic tag_only;
    line_flags_t flags;
    int started;
    int returned;

    assign prod_bus.valid[e] = valid;
    assign prod_bus.first[e] = first;
    assign prod_bus.last[e] = last;
    assign prod_bus.lane[e] = lane;
    assign prod_bus.ctx[e] = ctx;
    assign prod_bus.slot[e] = slot;
    assign prod_bus.depth[e] = depth;
    assign prod_bus.line_end[e] = line_end;
    assign prod_bus.tag_only[e] = tag_only;
    assign prod_bus.flags[e] = flags;

    always @(posedge clk) begin
      if (!rst_n) begin
        returned <= 0;
      end else if (prod_bus.credit[e]) begin
        returned <= returned + 1;
      end
    end

    // a frame follows the previous one directly unless the model idles in between
    task automatic idle_cycle();
      valid <= 1'b0;
      first <= 1'b0;
      last  <= 1'b0;
      @(posedge clk);
    endtask

    initial begin
      int done_run;
      valid = 1'b0;
      first = 1'b0;
      last = 1'b0;
      done_run = 0;
      forever begin
        while (run_id == done_run) idle_cycle();
        done_run = run_id;
        run_engine(run_first, run_last);
      end
    end

    // the queues are empty when a run starts, after a drain or a reset
    task automatic run_engine(input int first_event, input int last_event);
      int run_epoch;
      run_epoch = epoch;
      started   = returned;
      for (int i = first_event; i < last_event; i++) begin
        int c;
        bit running[SLOTS];
        bit any;
        c = events[i].ctx;
        while (!(ctx_event[c] == i && (ctx_run[c].triggered || ctx_run[c].skipped))) begin
          idle_cycle();
          if (epoch != run_epoch) return;
        end
        if (events[i].skipped) continue;
        any = 1'b0;
        for (int s = 0; s < SLOTS; s++) begin
          running[s] = (s * ENGINES + e) < events[i].lines;
          any |= running[s];
        end
        for (int n = 0; any; n++) begin
          any = 1'b0;
          for (int s = 0; s < SLOTS; s++) begin
            int l;
            bit tag;
            bit ends;
            longint acc;
            if (!running[s]) continue;
            l = s * ENGINES + e;
            tag = events[i].tag_end[l] && (n == events[i].len[l]);
            ends = !events[i].tag_end[l] && (n == events[i].len[l] - 1);
            while (started - returned >= int'(SUM_CREDITS)) begin
              idle_cycle();
              if (epoch != run_epoch) return;
            end
            if (ready_percent < 100) begin
              repeat ($urandom_range(0, 1) * $urandom_range(0, 4)) idle_cycle();
            end
            if (epoch != run_epoch) return;
            started++;
            acc = 0;
            for (int g = 0; g < GROUPS; g++) begin
              valid <= 1'b1;
              first <= (g == 0);
              last <= (g == GROUPS - 1);
              ctx <= ctx_t'(c);
              slot <= SLOT_W'(s);
              depth <= depth_t'(n);
              line_end <= ends;
              tag_only <= tag;
              flags <= frame_flags[i][l][n];
              for (int j = 0; j < LANES; j++) begin
                prod_t p;
                p = random_product(events[i].mode);
                lane[j] <= p;
                acc += longint'(p);
              end
              @(posedge clk);
              if (epoch != run_epoch) return;
            end
            if (!tag) begin
              expect_rf[i][l][n] = reference_rf(acc, events[i].shift);
              expect_rf_set[i][l][n] = 1'b1;
            end
            if (tag || ends) begin
              running[s] = 1'b0;
            end
            any |= running[s];
          end
        end
      end
    endtask
  end

  // output backpressure
  always @(posedge clk) begin
    strm_bus.ready <= ($urandom_range(0, 99) < ready_percent);
  end

  // stream monitor
  always @(posedge clk) begin
    if (rst_n && strm_bus.valid && strm_bus.ready) begin
      expect_t expected;
      strm_t   word;
      word = strm_bus.data;
      if (expect_queue.size() == 0) begin
        $fatal(1, "unexpected word kind %0d ctx %0d", word.kind, word.ctx);
      end
      expected = expect_queue.pop_front();
      if (word.kind != expected.kind || word.ctx != ctx_t'(expected.ctx) || word.line != line_t'(expected.line)
          || word.depth != depth_t'(expected.depth) || word.flags != expected.flags) begin
        $fatal(
            1,
            "event %0d: got kind %0d ctx %0d line %0d depth %0d flags %b, expected %0d %0d %0d %0d %b",
            expected.event_index, word.kind, word.ctx, word.line, word.depth, word.flags,
            expected.kind, expected.ctx, expected.line, expected.depth, expected.flags);
      end
      if (word.kind == STRM_SAMPLE) begin
        rf_t rf;
        rf = expect_rf[expected.event_index][expected.line][expected.depth];
        if (!expect_rf_set[expected.event_index][expected.line][expected.depth]) begin
          $fatal(1, "sample emitted before its frame ended");
        end
        if (word.data != WORD_W'(rf)) begin
          $fatal(1, "event %0d line %0d depth %0d: data %h, expected %h", expected.event_index,
                 expected.line, expected.depth, word.data, WORD_W'(rf));
        end
        if (rf == 24'h7fffff || rf == 24'h800000) saturated++;
        samples_checked++;
      end
      if (expected.event_index == RATE_EVENT && (word.kind == STRM_SAMPLE || word.kind == STRM_LINE_END)) begin
        if (rate_words == 0) rate_first = cycle;
        rate_last = cycle;
        rate_words++;
      end
      if (word.kind == STRM_EVENT_START && !(ctx_allocated[word.ctx]
          && (ctx_run[word.ctx].triggered || ctx_run[word.ctx].skipped))) begin
        $fatal(1, "event %0d: started in context %0d before its trigger", expected.event_index,
               word.ctx);
      end
      if (word.data != '0 && word.kind != STRM_SAMPLE) begin
        $fatal(1, "marker with nonzero data");
      end
      if (word.kind == STRM_EVENT_END) begin
        release_request[word.ctx] = 1'b1;
        if (events[expected.event_index].hold >= 0) begin
          release_cycle[word.ctx] = cycle + events[expected.event_index].hold;
        end else begin
          release_cycle[word.ctx] = cycle +
              (($urandom_range(0, 1) == 1) ? $urandom_range(0, MAX_RELEASE_DELAY) : 0);
        end
        events_done++;
      end
      words_checked++;
    end
  end

  int reset_words;

  task automatic start_run(input int first_event, input int last_event, input bit prompt);
    run_first = first_event;
    run_last  = last_event;
    run_id++;
    fork
      run_contexts(first_event, last_event, prompt);
    join_none
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    ready_percent = 100;
    words_checked = 0;
    samples_checked = 0;
    saturated = 0;
    events_done = 0;
    rate_words = 0;
    epoch = 0;
    run_id = 0;
    next_ctx = 0;
    rst_n = 1'b0;
    reset_contexts();
    build_events(0, EVENTS);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // full rate, then light and heavy backpressure
    start_run(0, EVENTS, 1'b0);
    while (events_done < EVENTS / 3) @(posedge clk);
    ready_percent = 50;
    while (events_done < 2 * EVENTS / 3) @(posedge clk);
    ready_percent = 10;
    while (events_done < EVENTS) @(posedge clk);
    repeat (20) @(posedge clk);
    if (expect_queue.size() != 0) $fatal(1, "%0d words missing", expect_queue.size());

    // reset in mid-traffic
    ready_percent = 70;
    build_events(EVENTS, EVENTS + RESET_EVENTS);
    start_run(EVENTS, EVENTS + RESET_EVENTS, 1'b0);
    reset_words = words_checked +
        $urandom_range(expect_queue.size() / 4, 3 * expect_queue.size() / 4);
    while (words_checked < reset_words) @(posedge clk);
    repeat ($urandom_range(0, 20)) @(posedge clk);
    epoch++;
    rst_n <= 1'b0;
    @(negedge clk);
    reset_contexts();
    repeat (3) @(posedge clk);
    if (strm_bus.valid || prod_bus.credit != '0) $fatal(1, "outputs active in reset");
    expect_queue.delete();
    next_ctx = 0;
    rst_n <= 1'b1;

    // a fresh run whose first event is triggered in the first cycle after reset
    build_events(EVENTS + RESET_EVENTS, TOTAL_EVENTS);
    ready_percent = 100;
    events_done   = 0;
    start_run(EVENTS + RESET_EVENTS, TOTAL_EVENTS, 1'b1);
    while (events_done < AFTER_EVENTS) @(posedge clk);
    repeat (20) @(posedge clk);
    if (first_sample - first_last != LATENCY) begin
      $fatal(1, "latency %0d cycles, expected %0d", first_sample - first_last, LATENCY);
    end

    // The first context stays allocated and triggered long after it is
    // streamed, while the other three are served. The merge then comes back
    // to it and must wait for its release, not stream it again.
    begin
      int first;
      int held_ctx;
      first = TOTAL_EVENTS;
      held_ctx = next_ctx;
      directed_event(first, 3, 4, 1'b0, HOLD_CYCLES);
      for (int i = 1; i < SERVED_EVENTS; i++) begin
        directed_event(first + i, i, 2, 1'b0, 0);
      end
      events_done = 0;
      start_run(first, first + SERVED_EVENTS, 1'b0);
      wait_events(SERVED_EVENTS, "served context");
      if (!ctx_allocated[held_ctx] || !ctx_run[held_ctx].triggered) begin
        $fatal(1, "served context: context %0d released before the merge came back", held_ctx);
      end
      while (ctx_allocated[held_ctx]) @(posedge clk);
    end

    // A skipped event is allocated before it is marked skipped. The merge
    // waits at its context meanwhile and must not start it as a full event.
    begin
      int first;
      first = TOTAL_EVENTS + SERVED_EVENTS;
      directed_event(first, 5, 3, 1'b1, 0);
      directed_event(first + 1, 4, 3, 1'b0, 0);
      directed_event(first + 2, 0, 0, 1'b0, 0);
      directed_event(first + 3, 2, 5, 1'b0, 0);
      events_done = 0;
      start_run(first, first + LATE_EVENTS, 1'b0);
      wait_events(LATE_EVENTS, "late skip");
    end
    repeat (20) @(posedge clk);

    if (expect_queue.size() != 0 || samples_checked == 0 || saturated == 0) begin
      $fatal(1, "incomplete: %0d words left, %0d samples, %0d saturated", expect_queue.size(),
             samples_checked, saturated);
    end
    $display("%0d words, %0d samples (%0d saturated), %0d events", words_checked, samples_checked,
             saturated, events_done);
    $display("full-rate event: %0d words in %0d cycles", rate_words, rate_last - rate_first + 1);
    // at reduced sizes four credits do not cover the credit round trip, so
    // the rate holds at full size only
    if (GROUPS == 8 && real'(rate_words) < MIN_RATE * real'(rate_last - rate_first + 1)) begin
      $fatal(1, "stream rate below %f words per cycle", MIN_RATE);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
