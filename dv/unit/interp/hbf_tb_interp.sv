module hbf_tb_interp;

  timeunit 1ns; timeprecision 1ps;

  import hbf_pkg::*;
  import hbf_tb_table_pkg::*;

  localparam int unsigned LATENCY = 6;
  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned RUN_CYCLES = 2500;
  localparam int unsigned TABLE_WORDS = INTERP_ROWS * TAPS;
  localparam int unsigned SWITCH_CYCLES = 2 * TABLE_WORDS + 64;
  localparam real PI = 3.14159265358979;

  typedef enum int {
    TABLE_RANDOM,
    TABLE_EXTREME,
    TABLE_NEAR_UNIT,
    TABLE_SMOOTH
  } table_mode_e;

  logic clk;
  logic rst_n;

  hbf_ctl_if ctl_bus ();

  logic in_valid;
  logic [INTERP_SET_W-1:0] in_set;
  logic [LANES-1:0][FRAC_W-1:0] in_frac;
  sample_t [LANES-1:0][TAPS-1:0] in_data;
  logic out_valid;
  interp_t [LANES-1:0] out_sample;

  hbf_interp dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctl       (ctl_bus.engine),
      .in_valid  (in_valid),
      .in_set    (in_set),
      .in_frac   (in_frac),
      .in_data   (in_data),
      .out_valid (out_valid),
      .out_sample(out_sample)
  );

  initial clk = 1'b0;
  always #1.5 clk = ~clk;

  int coef_model[INTERP_SETS][INTERP_ROWS][TAPS];
  int expected[RUN_CYCLES][LANES];
  logic expected_valid[RUN_CYCLES];
  int hits[INTERP_SETS][LANES][FRAC_STEPS];
  int checked;
  int saturated;
  int cycles;

  // reference: the two rows' filters weighted by (8 - s) and s, summed exactly
  function automatic int reference(input int set, input int frac, input sample_t data[TAPS]);
    int phase;
    int sub;
    longint low;
    longint high;
    longint total;
    longint scaled;
    phase = frac / 8;
    sub   = frac % 8;
    low   = 0;
    high  = 0;
    for (int t = 0; t < TAPS; t++) begin
      low += longint'(coef_model[set][phase][t]) * longint'(data[t]);
      high += longint'(coef_model[set][phase+1][t]) * longint'(data[t]);
    end
    total  = longint'(8 - sub) * low + longint'(sub) * high;
    scaled = (total + 32768) >>> 16;
    if (scaled > 32767) return 32767;
    if (scaled < -32768) return -32768;
    return int'(scaled);
  endfunction

  function automatic sample_t random_sample(input table_mode_e mode);
    int pick;
    pick = $urandom_range(0, 7);
    case (pick)
      0: return (mode == TABLE_EXTREME) ? sample_t'(-8192) : sample_t'(8191);
      1: return (mode == TABLE_EXTREME) ? sample_t'(8191) : sample_t'(-8192);
      default: return sample_t'($urandom);
    endcase
  endfunction

  // the upper half of the word is noise that must be ignored
  task automatic write_coef(input int set, input int index, input int value);
    write_table(ctl_bus, clk, TBL_INTERP, set * INTERP_SET_STRIDE + index,
                (32'($urandom) & 32'hffff_0000) | 32'(value & 16'hffff));
    coef_model[set][index/TAPS][index%TAPS] = 32'(signed'(16'(value)));
  endtask

  function automatic int table_value(input table_mode_e mode, input int row, input int tap);
    real delay;
    real x;
    real sinc;
    real window;
    case (mode)
      TABLE_RANDOM: return $urandom_range(0, 65535);
      TABLE_EXTREME: return (tap % 2 == 0) ? 32767 : -32768;
      TABLE_NEAR_UNIT:
      return $urandom_range(0, 4095) - 2048 + ((tap == WINDOW_PRE + row / 16) ? 16384 : 0);
      default: begin
        // a windowed sinc, close to the default table in shape
        delay = real'(WINDOW_PRE) + real'(row) / 16.0;
        x = real'(tap) - delay;
        if (x == 0.0) return 16384;
        sinc   = $sin(PI * x) / (PI * x);
        window = 0.54 + 0.46 * $cos(PI * x / 4.5);
        return int'(16384.0 * sinc * window);
      end
    endcase
  endfunction

  task automatic load_set(input int set, input table_mode_e mode);
    for (int i = 0; i < TABLE_WORDS; i++) begin
      write_coef(set, i, table_value(mode, i / TAPS, i % TAPS));
    end
  endtask

  // set 1 gets the next mode's table, so the sets always differ
  task automatic load_table(input table_mode_e mode);
    load_set(0, mode);
    load_set(1, table_mode_e'((int'(mode) + 1) % 4));

    // the gaps past each set, the words past both sets and other tables'
    // words are ignored
    write_table(ctl_bus, clk, TBL_INTERP, TABLE_WORDS, 32'h7fff);
    write_table(ctl_bus, clk, TBL_INTERP, INTERP_SET_STRIDE - 1, 32'h7fff);
    write_table(ctl_bus, clk, TBL_INTERP, INTERP_SET_STRIDE + TABLE_WORDS + 8, 32'h7fff);
    write_table(ctl_bus, clk, TBL_INTERP,
                INTERP_SETS * INTERP_SET_STRIDE + $urandom_range(0, TABLE_WORDS - 1), 32'h7fff);
    write_table(ctl_bus, clk, TBL_INTERP,
                (1 << TBL_INDEX_W) - 1 - $urandom_range(0, TABLE_WORDS - 1), 32'h7fff);
    write_table(ctl_bus, clk, TBL_WINDOW, $urandom_range(0, TABLE_WORDS - 1), 32'h7fff);
    write_table(ctl_bus, clk, TBL_IQ, TABLE_WORDS - 1 - $urandom_range(0, 7), 32'h4000);
  endtask

  function automatic void reset_model();
    for (int k = 0; k < INTERP_SETS; k++) begin
      for (int r = 0; r < INTERP_ROWS; r++) begin
        for (int t = 0; t < TAPS; t++) begin
          coef_model[k][r][t] = (r == PHASES && t == WINDOW_PRE + 1) ? 16384 : 0;
        end
      end
    end
  endfunction

  // inputs change at the falling edge, and the output seen at a falling edge
  // belongs to the inputs applied LATENCY falling edges earlier
  // a negative set picks a random set for every input
  task automatic run(input int count, input table_mode_e mode, input bit sweep, input int set);
    for (int c = 0; c < count + LATENCY; c++) begin
      @(negedge clk);
      if (c >= LATENCY) begin
        if (out_valid !== expected_valid[c-LATENCY]) begin
          $fatal(1, "cycle %0d: out_valid %b, expected %b", c, out_valid,
                 expected_valid[c-LATENCY]);
        end
        for (int l = 0; l < LANES; l++) begin
          int want;
          want = expected[c-LATENCY][l];
          if (int'(out_sample[l]) != want) begin
            $fatal(1, "mode %0d cycle %0d lane %0d: got %0d, expected %0d", mode, c, l,
                   out_sample[l], want);
          end
          checked++;
          if (want == 32767 || want == -32768) saturated++;
        end
      end
      if (c < count) begin
        in_valid = ($urandom_range(0, 3) != 0);
        in_set = INTERP_SET_W'((set < 0) ? $urandom_range(0, INTERP_SETS - 1) : set);
        expected_valid[c] = in_valid;
        for (int l = 0; l < LANES; l++) begin
          sample_t window[TAPS];
          int frac;
          frac = sweep ? (c * 5 + l) % FRAC_STEPS : $urandom_range(0, FRAC_STEPS - 1);
          for (int t = 0; t < TAPS; t++) begin
            window[t] = random_sample(mode);
            in_data[l][t] = window[t];
          end
          in_frac[l] = FRAC_W'(frac);
          expected[c][l] = reference(int'(in_set), frac, window);
          hits[in_set][l][frac]++;
        end
      end else begin
        in_valid = 1'b0;
      end
    end
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog expired");
  end

  initial begin
    int seed;
    int missing;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checked = 0;
    saturated = 0;
    cycles = 0;
    foreach (hits[k, l, f]) hits[k][l][f] = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_set = '0;
    in_frac = '0;
    in_data = '0;
    ctl_bus.tbl_valid = 1'b0;
    ctl_bus.tbl_id = TBL_INTERP;
    ctl_bus.tbl_index = '0;
    ctl_bus.tbl_data = '0;
    repeat (4) @(posedge clk);

    // reset tables: zero rows and the one-sample delay in the last row
    @(negedge clk);
    rst_n = 1'b1;
    reset_model();
    run(200, TABLE_RANDOM, 1'b1, -1);

    for (int mode = TABLE_RANDOM; mode <= TABLE_SMOOTH; mode++) begin
      load_table(table_mode_e'(mode));
      run(RUN_CYCLES, table_mode_e'(mode), mode == TABLE_SMOOTH, -1);
    end

    // load set 1 while set 0 is in use, then switch to it
    fork
      run(SWITCH_CYCLES, TABLE_NEAR_UNIT, 1'b0, 0);
      load_set(1, TABLE_RANDOM);
    join
    run(400, TABLE_RANDOM, 1'b1, 1);

    // and the other way round
    fork
      run(SWITCH_CYCLES, TABLE_RANDOM, 1'b0, 1);
      load_set(0, TABLE_NEAR_UNIT);
    join
    run(400, TABLE_NEAR_UNIT, 1'b1, 0);

    // a reset in the middle restores the reset table
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    reset_model();
    run(200, TABLE_NEAR_UNIT, 1'b1, -1);

    missing = 0;
    foreach (hits[k, l, f]) if (hits[k][l][f] == 0) missing++;
    if (missing != 0 || saturated == 0 || checked < 4 * RUN_CYCLES * LANES) begin
      $fatal(1, "too few checks: %0d results, %0d saturated, %0d lane fractions never applied",
             checked, saturated, missing);
    end
    $display("checked %0d lane results over %0d fractions per lane and set, %0d saturated",
             checked, FRAC_STEPS, saturated);
    $display("TEST PASSED");
    $finish;
  end

endmodule
