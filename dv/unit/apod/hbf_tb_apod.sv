module hbf_tb_apod;

  import hbf_pkg::*;
  import hbf_tb_table_pkg::*;

  localparam int unsigned LATENCY = 13;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned MAX_RUN = 8192;

  logic clk;
  logic rst_n;

  hbf_ctl_if ctl_bus ();

  logic in_valid;
  ctx_t in_ctx;
  logic [GROUP_W-1:0] in_group;
  depth_t in_depth;
  logic signed [23:0] in_center0;
  logic signed [23:0] in_center_step;
  logic [23:0] in_half_step;
  logic out_valid;
  weight_t [LANES-1:0] out_weight;
  logic [LANES-1:0] out_inside;

  hbf_apod dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl           (ctl_bus.engine),
      .in_valid      (in_valid),
      .in_ctx        (in_ctx),
      .in_group      (in_group),
      .in_depth      (in_depth),
      .in_center0    (in_center0),
      .in_center_step(in_center_step),
      .in_half_step  (in_half_step),
      .out_valid     (out_valid),
      .out_weight    (out_weight),
      .out_inside    (out_inside)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int window_model[WINDOW_ENTRIES];
  int count_model[PROBES];
  int expected[MAX_RUN][LANES];
  bit expected_inside[MAX_RUN][LANES];
  logic expected_valid[MAX_RUN];
  longint step_params[MAX_RUN][6];
  int checked;
  int inside_count;
  int zero_inside_count;
  int edge_count;
  int cycles;

  // weight of one lane, written from the aperture rules of the lane datapath
  function automatic int reference(input longint center0, input longint center_step,
                                   input longint half_step, input longint depth, input int elements,
                                   input int element, output bit in_aperture, output int index);
    longint centre;
    longint half_raw;
    longint half;
    longint offset;
    longint mant;
    longint seed;
    longint check;
    longint correction;
    longint recip;
    longint scaled;
    int k;
    int shift;
    int count;
    count = (elements > 128) ? 128 : elements;
    centre = center0 * 256 + depth * center_step;
    half_raw = depth * half_step;
    half = (half_raw < longint'(count) * (1 << 23)) ? half_raw : longint'(count) * (1 << 23);
    if (half < (1 << 23)) half = 1 << 23;
    k = 0;
    for (int b = 0; b < 40; b++) begin
      if ((half >> b) != 0) k = b;
    end
    shift = k - 15;
    mant = half >> shift;
    seed = (longint'(1) << 23) / (129 + 2 * ((mant >> 9) % 64));
    check = (mant * seed) >> 15;
    correction = (longint'(1) << 17) - check;
    recip = (seed * correction) >> 16;
    offset = longint'(element) * (1 << 24) - centre;
    in_aperture = (element < count) && (offset <= half) && (offset >= -half);
    scaled = ((offset >>> shift) * recip) >>> 24;
    scaled += 128;
    if (scaled < 0) scaled = 0;
    if (scaled > 255) scaled = 255;
    index = int'(scaled);
    return in_aperture ? window_model[index] : 0;
  endfunction

  task automatic load_tables(input int pass);
    for (int i = 0; i < WINDOW_ENTRIES; i++) begin
      int value;
      value = ($urandom_range(0, 7) == 0) ? 0 : $urandom_range(1, 65535);
      window_model[i] = value;
      write_table(ctl_bus, clk, TBL_WINDOW, i, (32'($urandom) & 32'hffff_0000) | 32'(value));
    end
    for (int p = 0; p < PROBES; p++) begin
      int value;
      case ((p + pass) % 4)
        0: value = 128;
        1: value = $urandom_range(1, 127);
        2: value = $urandom_range(129, 255);
        default: value = $urandom_range(0, 3);
      endcase
      count_model[p] = value;
      write_table(ctl_bus, clk, TBL_PROBE, p * 4 + 1, 32'(value));
      // other probe fields must not change the count
      write_table(ctl_bus, clk, TBL_PROBE, p * 4, 32'($urandom_range(0, 255)));
      write_table(ctl_bus, clk, TBL_PROBE, p * 4 + 2, 32'($urandom_range(0, 255)));
    end
  endtask

  // inputs change at the falling edge; the output at a falling edge belongs
  // to the inputs applied LATENCY falling edges earlier
  task automatic run(input int count, input int style);
    for (int c = 0; c < count + LATENCY; c++) begin
      @(negedge clk);
      if (c >= LATENCY) begin
        if (out_valid !== expected_valid[c-LATENCY]) $fatal(1, "out_valid wrong at %0d", c);
        if (out_valid) begin
          for (int l = 0; l < LANES; l++) begin
            if (int'(out_weight[l]) != expected[c-LATENCY][l]) begin
              $fatal(
                  1,
                  "step %0d lane %0d: got %0d, expected %0d (centre %0d step %0d half %0d depth %0d elements %0d group %0d)",
                  c - LATENCY, l, out_weight[l], expected[c-LATENCY][l], step_params[c-LATENCY][0],
                  step_params[c-LATENCY][1], step_params[c-LATENCY][2], step_params[c-LATENCY][3],
                  step_params[c-LATENCY][4], step_params[c-LATENCY][5]);
            end
            if (out_inside[l] !== expected_inside[c-LATENCY][l]) begin
              $fatal(1, "step %0d lane %0d: inside %0b, expected %0b", c - LATENCY, l,
                     out_inside[l], expected_inside[c-LATENCY][l]);
            end
            checked++;
          end
        end
      end
      if (c < count) begin
        longint center0;
        longint center_step;
        longint half_step;
        longint depth;
        int probe;
        int group;
        probe = $urandom_range(0, PROBES - 1);
        group = $urandom_range(0, GROUPS - 1);
        case (style)
          0: begin
            depth = $urandom_range(0, 64);
            center0 = longint'($urandom_range(0, 137 * 256)) * 256 - 10 * 65536;
            center_step = longint'($urandom_range(0, 1 << 18)) - (1 << 17);
            half_step = $urandom_range(0, 1 << 23);
          end
          1: begin
            depth = $urandom_range(0, 32767);
            center0 = longint'($signed(24'($urandom)));
            center_step = longint'($signed(24'($urandom)));
            half_step = $urandom_range(0, (1 << 24) - 1);
          end
          default: begin
            depth = $urandom_range(0, 4000);
            center0 = longint'($urandom_range(0, 127)) * 65536 +
                (($urandom_range(0, 3) == 0) ? 32768 : 0);
            center_step = ($urandom_range(0, 1) == 0) ? 0 :
                longint'($urandom_range(0, 4096)) - 2048;
            half_step = $urandom_range(0, 1 << 16);
          end
        endcase
        if (style != 1 && c % 7 == 0) depth = 0;
        in_valid = ($urandom_range(0, 4) != 0);
        in_ctx = ctx_t'($urandom_range(0, CONTEXTS - 1));
        ctl_bus.ctx_cfg[in_ctx].probe = 2'(probe);
        in_group = GROUP_W'(group);
        in_depth = depth_t'(depth);
        in_center0 = 24'(center0);
        in_center_step = 24'(center_step);
        in_half_step = 24'(half_step);
        expected_valid[c] = in_valid;
        step_params[c] = '{center0, center_step, half_step, depth, count_model[probe], group};
        for (int l = 0; l < LANES; l++) begin
          bit in_aperture;
          int index;
          expected[c][l] = reference(
              center0,
              center_step,
              half_step,
              depth,
              count_model[probe],
              group * LANES + l,
              in_aperture,
              index
          );
          expected_inside[c][l] = in_aperture;
          if (in_valid && in_aperture) begin
            inside_count++;
            if (expected[c][l] == 0) zero_inside_count++;
            if (index == 0 || index == 255 || index == 128) edge_count++;
          end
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
    inside_count = 0;
    zero_inside_count = 0;
    edge_count = 0;
    cycles = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_ctx = '0;
    in_group = '0;
    in_depth = '0;
    in_center0 = '0;
    in_center_step = '0;
    in_half_step = '0;
    ctl_bus.tbl_valid = 1'b0;
    ctl_bus.tbl_id = TBL_WINDOW;
    ctl_bus.tbl_index = '0;
    ctl_bus.tbl_data = '0;
    for (int c = 0; c < CONTEXTS; c++) ctl_bus.ctx_cfg[c] = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int pass = 0; pass < 4; pass++) begin
      load_tables(pass);
      repeat (LATENCY + 2) @(negedge clk);
      for (int style = 0; style < 3; style++) begin
        run(2000, style);
      end
    end

    if (checked < 15000 * LANES || inside_count < 8000 || zero_inside_count < 500
        || edge_count < 100) begin
      $fatal(1,
             "too few checks: %0d weights, %0d inside, %0d zero inside, %0d at the ends or centre",
             checked, inside_count, zero_inside_count, edge_count);
    end
    $display("checked %0d weights, %0d inside (%0d of weight 0), %0d at index 0, 128 or 255",
             checked, inside_count, zero_inside_count, edge_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
