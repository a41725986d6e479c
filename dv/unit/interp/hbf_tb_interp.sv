module hbf_tb_interp;

  import hbf_pkg::*;

  localparam int unsigned LATENCY = 5;
  localparam int unsigned WATCHDOG = 200000;

  logic clk;
  logic rst_n;

  hbf_ctl_if ctl_bus ();

  logic in_valid;
  logic [LANES-1:0][FRAC_W-1:0] in_frac;
  sample_t [LANES-1:0][TAPS-1:0] in_data;
  logic out_valid;
  interp_t [LANES-1:0] out_sample;

  hbf_interp dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctl       (ctl_bus.engine),
      .in_valid  (in_valid),
      .in_frac   (in_frac),
      .in_data   (in_data),
      .out_valid (out_valid),
      .out_sample(out_sample)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int coef_model[PHASES][TAPS];
  localparam int unsigned MAX_RUN = 4096;
  int expected  [MAX_RUN][LANES];
  int checked;
  int saturated;
  int cycles;

  function automatic int reference(input int phase, input sample_t data[TAPS]);
    longint sum;
    longint scaled;
    sum = 0;
    for (int t = 0; t < TAPS; t++) begin
      sum += longint'(coef_model[phase][t]) * longint'(data[t]);
    end
    scaled = (sum + 4096) >>> 13;
    if (scaled > 32767) return 32767;
    if (scaled < -32768) return -32768;
    return int'(scaled);
  endfunction

  function automatic sample_t random_sample(input int mode);
    case ($urandom_range(
        0, 7
    ))
      0: return (mode == 1) ? sample_t'(-8192) : sample_t'(8191);
      1: return (mode == 1) ? sample_t'(8191) : sample_t'(-8192);
      default: return sample_t'($urandom);
    endcase
  endfunction

  task automatic write_table(input int index, input logic [31:0] data);
    @(negedge clk);
    ctl_bus.tbl_valid = 1'b1;
    ctl_bus.tbl_id = TBL_INTERP;
    ctl_bus.tbl_index = TBL_INDEX_W'(index);
    ctl_bus.tbl_data = data;
    @(negedge clk);
    ctl_bus.tbl_valid = 1'b0;
  endtask

  task automatic write_coef(input int index, input int value);
    write_table(index, (32'($urandom) & 32'hffff_0000) | 32'(value & 16'hffff));
    coef_model[index/TAPS][index%TAPS] = 32'(signed'(16'(value)));
  endtask

  task automatic load_table(input int mode);
    for (int i = 0; i < PHASES * TAPS; i++) begin
      int value;
      case (mode)
        0: value = $urandom_range(0, 65535);
        1: value = ((i % TAPS) % 2 == 0) ? 32767 : -32768;
        default: value = $urandom_range(0, 4095) - 2048 + (((i % TAPS) == 3) ? 16384 : 0);
      endcase
      write_coef(i, value);
    end
    // an index past the table must be ignored
    write_table(PHASES * TAPS, 32'h7fff);
    @(posedge clk);
  endtask

  // inputs change at the falling edge, and the output seen at a falling edge
  // belongs to the inputs applied LATENCY falling edges earlier
  task automatic run(input int count, input int mode);
    for (int c = 0; c < count + LATENCY; c++) begin
      @(negedge clk);
      if (c >= LATENCY) begin
        for (int l = 0; l < LANES; l++) begin
          int want;
          want = expected[c-LATENCY][l];
          if (int'(out_sample[l]) != want) begin
            $fatal(1, "lane %0d: got %0d, expected %0d", l, out_sample[l], want);
          end
          checked++;
          if (want == 32767 || want == -32768) saturated++;
        end
      end
      if (c < count) begin
        in_valid = ($urandom_range(0, 3) != 0);
        for (int l = 0; l < LANES; l++) begin
          sample_t window[TAPS];
          int phase;
          phase = $urandom_range(0, PHASES - 1);
          for (int t = 0; t < TAPS; t++) begin
            window[t] = random_sample(mode);
            in_data[l][t] = window[t];
          end
          in_frac[l] = FRAC_W'(phase) << SUBPHASE_W;
          expected[c][l] = reference(phase, window);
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
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checked = 0;
    saturated = 0;
    cycles = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_frac = '0;
    in_data = '0;
    ctl_bus.tbl_valid = 1'b0;
    ctl_bus.tbl_id = TBL_INTERP;
    ctl_bus.tbl_index = '0;
    ctl_bus.tbl_data = '0;
    repeat (4) @(posedge clk);

    // coefficients are zero after reset
    rst_n <= 1'b1;
    @(posedge clk);
    for (int p = 0; p < PHASES; p++) begin
      for (int t = 0; t < TAPS; t++) begin
        coef_model[p][t] = 0;
      end
    end
    run(50, 0);

    for (int mode = 0; mode < 3; mode++) begin
      load_table(mode);
      repeat (LATENCY + 2) @(posedge clk);
      run(3000, mode);
    end

    if (checked < 9050 * LANES || saturated == 0) begin
      $fatal(1, "too few checks: %0d results, %0d saturated", checked, saturated);
    end
    $display("checked %0d lane results, %0d saturated", checked, saturated);
    $display("TEST PASSED");
    $finish;
  end

endmodule
