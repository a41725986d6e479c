module hbf_tb_ctl_span;

  import hbf_pkg::*;
  import hbf_geom_pkg::*;

  import "DPI-C" function void span_tb_init(
    int groups,
    int engines,
    int bank_words,
    int seed
  );
  import "DPI-C" function int span_tb_event(int index);
  import "DPI-C" function int span_tb_point(int k);
  import "DPI-C" function int span_tb_prototype_points();
  import "DPI-C" function int span_tb_lines();
  import "DPI-C" function int span_tb_samples();
  import "DPI-C" function int span_tb_elements();
  import "DPI-C" function int span_tb_tx_mode();
  import "DPI-C" function int span_tb_half_step();
  import "DPI-C" function int span_tb_focal(int line);

  localparam int unsigned WATCHDOG = 20_000_000;
  localparam int RANDOM_EVENTS = 2000;
  localparam int LINE_SPACING = 24;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // checkpoint generator
  logic clear;
  depth_t samples;
  logic [7:0] elements;
  tx_mode_e tx_mode;
  logic const_valid;
  logic [23:0] line_half;
  logic line_write;
  depth_t line_focal;
  logic depths_busy;
  logic start;
  logic advance;
  logic point_valid;
  depth_t point;
  logic point_last;

  hbf_ctl_span_depths u_depths (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .samples    (samples),
      .elements   (elements),
      .tx_mode    (tx_mode),
      .const_valid(const_valid),
      .line_half  (line_half),
      .line_write (line_write),
      .line_focal (line_focal),
      .busy       (depths_busy),
      .start      (start),
      .advance    (advance),
      .point_valid(point_valid),
      .point      (point),
      .point_last (point_last)
  );

  int failures;
  int points_checked;
  int events_checked;

  task automatic check_depths(input int index);
    int count;
    int k;
    int lines;

    count = span_tb_event(index);
    lines = span_tb_lines();
    if (count != span_tb_prototype_points()) begin
      failures++;
      $display("event %0d: %0d checkpoints listed, the prototype walked %0d", index, count,
               span_tb_prototype_points());
    end
    @(negedge clk);
    clear = 1'b1;
    samples = depth_t'(span_tb_samples());
    elements = 8'(span_tb_elements());
    tx_mode = tx_mode_e'(span_tb_tx_mode());
    @(negedge clk);
    clear = 1'b0;
    const_valid = 1'b1;
    line_half = 24'(span_tb_half_step());
    @(negedge clk);
    const_valid = 1'b0;
    for (int l = 0; l < lines; l++) begin
      line_write = 1'b1;
      line_focal = depth_t'(span_tb_focal(l));
      @(negedge clk);
      line_write = 1'b0;
      repeat (LINE_SPACING - 1) @(negedge clk);
    end
    while (depths_busy) @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    k = 0;
    forever begin
      int wait_cycles;

      wait_cycles = 0;
      while (!point_valid) begin
        @(negedge clk);
        wait_cycles++;
        if (wait_cycles > 200) $fatal(1, "event %0d: no checkpoint %0d", index, k);
      end
      if (k >= count || int'(point) != span_tb_point(k)) begin
        failures++;
        if (failures <= 10) begin
          $display("event %0d: checkpoint %0d is %0d, expected %0d of %0d", index, k, point,
                   (k < count) ? span_tb_point(k) : -1, count);
        end
      end
      points_checked++;
      k++;
      advance = 1'b1;
      @(negedge clk);
      advance = 1'b0;
      if (point_last) break;
    end
    if (k != count) begin
      failures++;
      if (failures <= 10) $display("event %0d: %0d checkpoints, expected %0d", index, k, count);
    end
    events_checked++;
  endtask

  initial begin
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    span_tb_init(int'(GROUPS), int'(ENGINES), int'(BANK_WORDS), seed);
    rst_n = 1'b0;
    clear = 1'b0;
    const_valid = 1'b0;
    line_write = 1'b0;
    start = 1'b0;
    advance = 1'b0;
    samples = '0;
    elements = '0;
    tx_mode = TX_FOCUSED;
    line_half = '0;
    line_focal = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int i = 0; i < RANDOM_EVENTS; i++) check_depths(i);

    $display("checkpoints: %0d events, %0d checkpoints compared, %0d mismatches", events_checked,
             points_checked, failures);
    if (failures != 0) begin
      $display("TEST FAILED");
      $fatal(1, "checkpoint mismatches");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
