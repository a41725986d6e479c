module hbf_tb_iq;

  import hbf_pkg::*;

  `include "iq_scipy_case.svh"

  localparam int MAX_EVENTS = 64;
  localparam int MAX_SAMPLES = 192;
  localparam int RANDOM_EVENTS = 36;
  localparam int RATE_LINES = 8;
  localparam int RATE_SAMPLES = 96;
  localparam real MIN_RATE = 0.95;
  localparam real MAX_ERROR_DB = -70.0;
  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int LATENCY = 16;

  typedef struct {
    bit out_iq;
    int decim;
    int taps;
    int set;
    bit [31:0] step;
    int shift;
    int lines;
    int len[MAX_LINES];
    bit late_end[MAX_LINES];
    int case_index;
  } event_t;

  typedef struct {
    strm_t word;
    int event_index;
  } expect_t;

  logic clk;
  logic rst_n;
  int unsigned seed;
  longint cycle;

  hbf_ctl_if ctl_bus ();
  hbf_strm_if rf_bus ();
  hbf_strm_if iq_bus ();

  hbf_iq u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl_bus.iq),
      .rf   (rf_bus.sink),
      .iq   (iq_bus.source)
  );

  event_t events[MAX_EVENTS];
  int rf_value[MAX_EVENTS][MAX_LINES][MAX_SAMPLES];
  line_flags_t sample_flags[MAX_EVENTS][MAX_LINES][MAX_SAMPLES + 1];
  int coef_mirror[IQ_SETS][IQ_TAPS];
  int cos_table[4096];
  int event_count;
  int events_sent;
  strm_t input_queue[$];
  expect_t expect_queue[$];
  int ctx_event[CONTEXTS];
  int ready_percent;
  int valid_percent;
  int outputs_checked;
  int iq_outputs_checked;
  int saturated;
  int events_done;
  int rate_event;
  int rate_outputs;
  longint rate_first;
  longint rate_last;
  real case_error_power[CASE_EVENTS];
  real case_signal_power[CASE_EVENTS];
  int case_checked;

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

  // latency of the first word after a reset, through an empty pipeline
  longint first_accept;
  longint first_output;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_accept <= -1;
      first_output <= -1;
    end else begin
      if (rf_bus.valid && rf_bus.ready && first_accept < 0) first_accept <= cycle;
      if (iq_bus.valid && first_output < 0) first_output <= cycle;
    end
  end

  // reference model of the baseband specification
  function automatic longint sat(input longint value, input int bits);
    longint top;
    top = (longint'(1) << (bits - 1)) - 1;
    if (value > top) return top;
    if (value < -top - 1) return -top - 1;
    return value;
  endfunction

  function automatic longint round_shift(input longint value, input int shift);
    if (shift == 0) return value;
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  function automatic void mix(input int x, input int n, input bit [31:0] step, output int i,
                              output int q);
    bit [31:0] phase;
    int k;
    phase = 32'(longint'(n) * longint'(step));
    k = int'(phase >> 20);
    i = int'(sat((longint'(x) * cos_table[k] + (longint'(1) << 21)) >>> 22, 18));
    q = int'(sat((longint'(x) * cos_table[(k+1024)%4096] + (longint'(1) << 21)) >>> 22, 18));
  endfunction

  function automatic bit [31:0] reference_output(input int event_index, input int line,
                                                 input int m);
    event_t ev;
    int decim;
    int taps;
    longint acc_i;
    longint acc_q;
    ev = events[event_index];
    decim = (ev.decim == 0) ? 1 : ev.decim;
    taps = (ev.taps > 64) ? 64 : ev.taps;
    acc_i = 0;
    acc_q = 0;
    for (int t = 0; t < taps; t++) begin
      int n;
      int i;
      int q;
      n = m * decim - t;
      if (n >= 0) begin
        mix(rf_value[event_index][line][n], n, ev.step, i, q);
        acc_i += longint'(coef_mirror[ev.set][t]) * i;
        acc_q += longint'(coef_mirror[ev.set][t]) * q;
      end
    end
    return {16'(sat(round_shift(acc_q, ev.shift), 16)), 16'(sat(round_shift(acc_i, ev.shift), 16))};
  endfunction

  // coefficient writes through the table broadcast
  task automatic write_table(input table_e id, input int index, input int value);
    @(negedge clk);
    ctl_bus.tbl_valid = 1'b1;
    ctl_bus.tbl_id = id;
    ctl_bus.tbl_index = TBL_INDEX_W'(index);
    ctl_bus.tbl_data = 32'(value) ^ 32'hdead0000;
    if (id == TBL_IQ && index < IQ_SETS * IQ_TAPS) begin
      coef_mirror[index/IQ_TAPS][index%IQ_TAPS] = int'($signed(16'(value)));
    end
    @(negedge clk);
    ctl_bus.tbl_valid = 1'b0;
  endtask

  // build one event and the words it gives
  task automatic add_event(input event_t ev);
    int i;
    int c;
    int max_depth;
    int decim;
    i = event_count;
    event_count++;
    events[i] = ev;
    c = i % CONTEXTS;
    decim = (ev.decim == 0) ? 1 : ev.decim;
    input_queue.push_back('{kind: STRM_EVENT_START, ctx: ctx_t'(c), line: '0, depth: '0,
                          flags: '0, data: '0});
    expect_queue.push_back('{input_queue[$], i});
    max_depth = 0;
    for (int l = 0; l < ev.lines; l++) begin
      if (ev.len[l] + 1 > max_depth) max_depth = ev.len[l] + 1;
    end
    for (int n = 0; n < max_depth; n++) begin
      for (int l = 0; l < ev.lines; l++) begin
        strm_t word;
        word = '{
            kind: STRM_SAMPLE,
            ctx: ctx_t'(c),
            line: line_t'(l),
            depth: depth_t'(n),
            flags: '0,
            data: '0
        };
        if (n < ev.len[l]) begin
          word.flags = sample_flags[i][l][n];
          word.data  = WORD_W'($signed(RF_W'(rf_value[i][l][n])));
          input_queue.push_back(word);
          if (!ev.out_iq) begin
            expect_queue.push_back('{word, i});
          end else if (n % decim == 0) begin
            word.depth = depth_t'(n / decim);
            word.data  = reference_output(i, l, n / decim);
            expect_queue.push_back('{word, i});
          end
        end
        if ((ev.late_end[l] || ev.len[l] == 0) ? (n == ev.len[l]) : (n == ev.len[l] - 1)) begin
          word.kind  = STRM_LINE_END;
          word.depth = depth_t'(ev.len[l]);
          word.flags = sample_flags[i][l][MAX_SAMPLES];
          word.data  = '0;
          input_queue.push_back(word);
          if (ev.out_iq) begin
            word.depth = depth_t'((ev.len[l] + decim - 1) / decim);
          end
          expect_queue.push_back('{word, i});
        end
      end
    end
    input_queue.push_back('{kind: STRM_EVENT_END, ctx: ctx_t'(c), line: '0, depth: '0,
                          flags: '0, data: '0});
    expect_queue.push_back('{input_queue[$], i});
  endtask

  function automatic event_t random_event();
    event_t ev;
    ev.out_iq = ($urandom_range(0, 3) != 0);
    ev.decim = $urandom_range(0, 16);
    ev.taps = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 70) : $urandom_range(48, 64);
    ev.set = $urandom_range(0, IQ_SETS - 1);
    ev.step = $urandom;
    ev.shift = ($urandom_range(0, 4) == 0) ? $urandom_range(0, 31) : $urandom_range(14, 22);
    ev.lines = ($urandom_range(0, 7) == 0) ? 0 : $urandom_range(1, MAX_LINES);
    ev.case_index = -1;
    for (int l = 0; l < MAX_LINES; l++) begin
      ev.len[l] = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 40) : 40;
      ev.late_end[l] = ($urandom_range(0, 2) == 0);
    end
    return ev;
  endfunction

  task automatic fill_random(input int i);
    int mode;
    mode = $urandom_range(0, 3);
    for (int l = 0; l < MAX_LINES; l++) begin
      for (int n = 0; n < MAX_SAMPLES; n++) begin
        unique case (mode)
          0: rf_value[i][l][n] = $signed(RF_W'($urandom));
          1: rf_value[i][l][n] = $urandom_range(0, 2 ** 16) - 2 ** 15;
          2: rf_value[i][l][n] = ($urandom_range(0, 1) == 1) ? -(2 ** 23) : 2 ** 23 - 1;
          default: rf_value[i][l][n] = $signed(RF_W'($urandom)) >>> $urandom_range(0, 16);
        endcase
      end
      for (int n = 0; n <= MAX_SAMPLES; n++) begin
        sample_flags[i][l][n] = ($urandom_range(0, 15) == 0) ?
            line_flags_t'($urandom_range(1, 31)) : '0;
      end
    end
  endtask

  // source, on falling edges so that ready is stable
  task automatic run_source();
    while (input_queue.size() != 0) begin
      strm_t word;
      word = input_queue.pop_front();
      if (word.kind == STRM_EVENT_START) begin
        int i;
        i = events_sent;
        while (ctx_event[word.ctx] != -1) begin
          rf_bus.valid = 1'b0;
          @(negedge clk);
        end
        ctx_event[word.ctx] = i;
        ctl_bus.ctx_cfg[word.ctx] = '0;
        ctl_bus.ctx_cfg[word.ctx].lines = 6'(events[i].lines);
        ctl_bus.ctx_cfg[word.ctx].out_iq = events[i].out_iq;
        ctl_bus.ctx_cfg[word.ctx].decim = 5'(events[i].decim);
        ctl_bus.ctx_cfg[word.ctx].iq_taps = 7'(events[i].taps);
        ctl_bus.ctx_cfg[word.ctx].iq_set = 2'(events[i].set);
        ctl_bus.ctx_cfg[word.ctx].nco_step = events[i].step;
        ctl_bus.ctx_cfg[word.ctx].iq_shift = SHIFT_W'(events[i].shift);
        events_sent++;
      end
      while ($urandom_range(
          0, 99
      ) >= valid_percent) begin
        rf_bus.valid = 1'b0;
        @(negedge clk);
      end
      rf_bus.valid = 1'b1;
      rf_bus.data  = word;
      while (!rf_bus.ready) @(negedge clk);
      @(negedge clk);
    end
    rf_bus.valid = 1'b0;
  endtask


  // sink and checker
  always @(negedge clk) begin
    logic ready;
    ready = ($urandom_range(0, 99) < ready_percent);
    iq_bus.ready = ready;
    if (rst_n && iq_bus.valid && ready) begin
      expect_t expected;
      strm_t   word;
      word = iq_bus.data;
      if (expect_queue.size() == 0) begin
        $fatal(1, "unexpected word kind %0d line %0d depth %0d", word.kind, word.line, word.depth);
      end
      expected = expect_queue.pop_front();
      if (word !== expected.word) begin
        $fatal(
            1,
            "event %0d: got kind %0d ctx %0d line %0d depth %0d flags %b data %h, expected %0d %0d %0d %0d %b %h",
            expected.event_index, word.kind, word.ctx, word.line, word.depth, word.flags,
            word.data, expected.word.kind, expected.word.ctx, expected.word.line,
            expected.word.depth, expected.word.flags, expected.word.data);
      end
      if (word.kind == STRM_SAMPLE) begin
        outputs_checked++;
        if (events[expected.event_index].out_iq) begin
          iq_outputs_checked++;
          if (word.data[15:0] == 16'h7fff || word.data[15:0] == 16'h8000) saturated++;
        end
        if (expected.event_index == rate_event) begin
          if (rate_outputs == 0) rate_first = cycle;
          rate_last = cycle;
          rate_outputs++;
        end
        if (events[expected.event_index].case_index >= 0) begin
          check_case(events[expected.event_index].case_index, int'(word.line), int'(word.depth),
                     word.data);
        end
      end
      if (word.kind == STRM_EVENT_END) begin
        ctx_event[word.ctx] = -1;
        events_done++;
      end
    end
  end

  // SciPy cross-check against the double-precision output
  task automatic check_case(input int index, input int line, input int m, input bit [31:0] data);
    real ref_i;
    real ref_q;
    real tol;
    real err_i;
    real err_q;
    int  row;
    row   = index * CASE_LINES + line;
    ref_i = CASE_REF[row][2*m];
    ref_q = CASE_REF[row][2*m+1];
    tol   = CASE_TOL[row][m];
    err_i = real'($signed(data[15:0])) - ref_i;
    err_q = real'($signed(data[31:16])) - ref_q;
    if (err_i > tol || -err_i > tol || err_q > tol || -err_q > tol) begin
      $fatal(1, "case %0d line %0d output %0d: %0d %0d against %f %f, bound %f", index, line, m,
             $signed(data[15:0]), $signed(data[31:16]), ref_i, ref_q, tol);
    end
    case_error_power[index] += err_i * err_i + err_q * err_q;
    case_signal_power[index] += ref_i * ref_i + ref_q * ref_q;
    case_checked++;
  endtask

  task automatic drain();
    fork
      run_source();
    join
    while (expect_queue.size() != 0) @(negedge clk);
    repeat (10) @(negedge clk);
  endtask

  task automatic reset_contexts();
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_event[c] = -1;
      ctl_bus.ctx_cfg[c] = '0;
      ctl_bus.ctx_run[c] = '0;
    end
  endtask

  initial begin
    event_t ev;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int k = 0; k < 4096; k++) begin
      cos_table[k] = int'(longint'(65536.0 * $cos(2.0 * 3.141592653589793 * real'(k) / 4096.0)));
    end
    cycle = 0;
    event_count = 0;
    events_sent = 0;
    outputs_checked = 0;
    iq_outputs_checked = 0;
    saturated = 0;
    events_done = 0;
    rate_event = -1;
    rate_outputs = 0;
    case_checked = 0;
    ready_percent = 100;
    valid_percent = 100;
    rf_bus.valid = 1'b0;
    rf_bus.data = '0;
    ctl_bus.tbl_valid = 1'b0;
    ctl_bus.tbl_id = TBL_IQ;
    ctl_bus.tbl_index = '0;
    ctl_bus.tbl_data = '0;
    ctl_bus.ctx_allocated = '0;
    reset_contexts();
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // random coefficients, then writes that must be ignored
    for (int s = 0; s < IQ_SETS; s++) begin
      for (int t = 0; t < IQ_TAPS; t++) begin
        write_table(TBL_IQ, s * IQ_TAPS + t, (s == 3 && t < 8) ? -32768 : int'($signed(16'($urandom)
                    )));
      end
    end
    write_table(TBL_WINDOW, 5, 1234);
    write_table(TBL_IQ, 256 + 5, 999);

    // random events under backpressure
    for (int i = 0; i < RANDOM_EVENTS; i++) begin
      fill_random(event_count);
      add_event(random_event());
      if (i == RANDOM_EVENTS / 3) begin
        drain();
        ready_percent = 60;
        valid_percent = 70;
      end else if (i == 2 * RANDOM_EVENTS / 3) begin
        drain();
        ready_percent = 15;
        valid_percent = 100;
      end
    end
    drain();

    // full rate at decimation 1 with 64 taps
    ready_percent = 100;
    valid_percent = 100;
    ev = random_event();
    ev.out_iq = 1'b1;
    ev.decim = 1;
    ev.taps = 64;
    ev.shift = 20;
    ev.lines = RATE_LINES;
    for (int l = 0; l < MAX_LINES; l++) begin
      ev.len[l] = RATE_SAMPLES;
      ev.late_end[l] = 1'b0;
    end
    rate_event = event_count;
    fill_random(event_count);
    add_event(ev);
    drain();

    // reset in mid-traffic, then an event from the first cycle after it
    for (int i = 0; i < 4; i++) begin
      fill_random(event_count);
      add_event(random_event());
    end
    fork
      run_source();
    join_none
    repeat ($urandom_range(100, 300)) @(negedge clk);
    rst_n = 1'b0;
    disable fork;
    input_queue.delete();
    expect_queue.delete();
    rf_bus.valid = 1'b0;
    reset_contexts();
    event_count = 0;
    events_sent = 0;
    @(negedge clk);
    if (rf_bus.ready || iq_bus.valid) $fatal(1, "ports active in reset");
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    ev = random_event();
    ev.out_iq = 1'b1;
    ev.lines = 3;
    fill_random(event_count);
    add_event(ev);
    drain();
    if (first_output - first_accept != LATENCY) begin
      $fatal(1, "latency %0d cycles, expected %0d", first_output - first_accept, LATENCY);
    end

    // SciPy cases: firwin taps into sets 0 to 3
    for (int k = 0; k < CASE_EVENTS; k++) begin
      for (int t = 0; t < IQ_TAPS; t++) begin
        write_table(TBL_IQ, k * IQ_TAPS + t, CASE_COEF[k][t]);
      end
    end
    ready_percent = 70;
    valid_percent = 90;
    for (int k = 0; k < CASE_EVENTS; k++) begin
      int i;
      i = event_count;
      ev.out_iq = 1'b1;
      ev.lines = int'(CASE_PARAM[k][0]);
      ev.decim = int'(CASE_PARAM[k][2]);
      ev.taps = int'(CASE_PARAM[k][3]);
      ev.set = int'(CASE_PARAM[k][4]);
      ev.step = 32'(CASE_PARAM[k][5]);
      ev.shift = int'(CASE_PARAM[k][6]);
      ev.case_index = k;
      case_error_power[k] = 0.0;
      case_signal_power[k] = 0.0;
      for (int l = 0; l < MAX_LINES; l++) begin
        ev.len[l] = CASE_SAMPLES;
        ev.late_end[l] = 1'b0;
        for (int n = 0; n < MAX_SAMPLES; n++) begin
          rf_value[i][l][n] = (l < CASE_LINES && n < CASE_SAMPLES) ? CASE_RF[k*CASE_LINES+l][n] : 0;
        end
        for (int n = 0; n <= MAX_SAMPLES; n++) sample_flags[i][l][n] = '0;
      end
      add_event(ev);

      // the integer model of the case script and this one must agree
      for (int l = 0; l < CASE_LINES; l++) begin
        for (int m = 0; m < (CASE_SAMPLES + ev.decim - 1) / ev.decim; m++) begin
          bit [31:0] model;
          model = reference_output(i, l, m);
          if ($signed(
                  model[15:0]
              ) != CASE_OUT[k*CASE_LINES+l][2*m] || $signed(
                  model[31:16]
              ) != CASE_OUT[k*CASE_LINES+l][2*m+1]) begin
            $fatal(1, "case %0d line %0d output %0d: reference models disagree", k, l, m);
          end
        end
      end
    end
    drain();

    for (int k = 0; k < CASE_EVENTS; k++) begin
      real db;
      db = 10.0 * $log10(case_error_power[k] / case_signal_power[k]);
      $display("case %0d: error %0.1f dB below the double-precision output", k, -db);
      if (db > MAX_ERROR_DB)
        $fatal(1, "case %0d error %0.1f dB above %0.1f dB", k, db, MAX_ERROR_DB);
    end
    $display("full-rate event: %0d outputs in %0d cycles", rate_outputs,
             rate_last - rate_first + 1);
    if (rate_outputs != RATE_LINES * RATE_SAMPLES
        || real'(rate_outputs) < MIN_RATE * real'(rate_last - rate_first + 1)) begin
      $fatal(1, "stream rate below %f outputs per cycle", MIN_RATE);
    end
    if (iq_outputs_checked == 0 || saturated == 0 || case_checked == 0) begin
      $fatal(1, "coverage hole: %0d I/Q outputs, %0d saturated, %0d case outputs",
             iq_outputs_checked, saturated, case_checked);
    end
    $display("%0d outputs (%0d I/Q, %0d saturated, %0d against SciPy), %0d events",
             outputs_checked, iq_outputs_checked, saturated, case_checked, events_done);
    $display("TEST PASSED");
    $finish;
  end

endmodule
