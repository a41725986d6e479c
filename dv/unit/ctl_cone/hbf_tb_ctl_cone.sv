module hbf_tb_ctl_cone;

  import hbf_pkg::*;
  import hbf_geom_pkg::*;
  import hbf_ctl_span_cone_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned WATCHDOG_CYCLES = 50_000_000;
  localparam int unsigned ELEMENT_ADDR_W = $clog2(PROBES * MAX_ELEMENTS);
  localparam int unsigned DRAIN_CYCLES = CONE_LOOP * CONE_PASSES + 8;
  localparam int unsigned RANDOM_EVENTS = 240;

  import "DPI-C" function int hbf_cone_event(
    input int seed,
    input int index,
    input int channels
  );
  import "DPI-C" function int hbf_cone_directed();
  import "DPI-C" function int hbf_cone_table_words();
  import "DPI-C" function void hbf_cone_table_word(
    input int i,
    output int id,
    output int index,
    output int data
  );
  import "DPI-C" function void hbf_cone_constants(
    output int probe,
    output int tx_mode,
    output longint scale,
    output int dir_cos,
    output longint center_z
  );
  import "DPI-C" function void hbf_cone_line(
    input int l,
    output longint origin_x,
    output longint origin_z,
    output longint dir_x,
    output longint dir_z,
    output longint s2,
    output int focal_sample,
    output int center0,
    output int center_step
  );
  import "DPI-C" function int hbf_cone_points();
  import "DPI-C" function int hbf_cone_point(input int k);
  import "DPI-C" function void hbf_cone_expect(
    input int line,
    input int n,
    output int low,
    output int high
  );

  typedef struct {
    int line;
    int depth;
    int low;
    int high;
  } expect_t;

  logic clk;
  logic rst_n;
  int unsigned seed;
  longint unsigned cycle;
  int errors;
  int compared;
  int empty_ranges;
  int whole_ranges;
  int split_ranges;
  int resets;
  longint unsigned first_result;
  longint unsigned last_result;
  int event_results;

  // table copy and unit
  logic tbl_valid;
  table_e tbl_id;
  logic [TBL_INDEX_W-1:0] tbl_index;
  logic [31:0] tbl_data;
  logic [1:0] probe;
  probe_kind_e kind;
  logic [7:0] count;
  logic [23:0] pitch;
  logic [23:0] radius;
  logic cone_re[CONE_READS];
  logic [ELEMENT_ADDR_W-1:0] cone_raddr[CONE_READS];
  pos_t cone_x[CONE_READS];
  pos_t cone_z[CONE_READS];
  logic signed [NORMAL_W-1:0] cone_nx[CONE_READS];
  logic signed [NORMAL_W-1:0] cone_nz[CONE_READS];
  pos_t unused_x;
  pos_t unused_z;

  logic [7:0] lane_elements;
  logic [SCALE_W-1:0] scale;
  logic [15:0] dir_cos;
  logic signed [COORD_W-1:0] center_z;
  logic req_valid;
  logic req_ready;
  line_const_t req_line;
  depth_t req_depth;
  line_t req_tag;
  logic dir_valid;
  line_t dir_tag;
  logic signed [CONE_INDEX_W-1:0] dir_low;
  logic signed [CONE_INDEX_W-1:0] dir_high;

  hbf_ctl_span_tables u_tables (
      .clk          (clk),
      .rst_n        (rst_n),
      .tbl_valid    (tbl_valid),
      .tbl_id       (tbl_id),
      .tbl_index    (tbl_index),
      .tbl_data     (tbl_data),
      .probe        (probe),
      .kind         (kind),
      .count        (count),
      .pitch        (pitch),
      .radius       (radius),
      .element_re   (1'b0),
      .element_raddr('0),
      .element_x    (unused_x),
      .element_z    (unused_z),
      .cone_re      (cone_re),
      .cone_raddr   (cone_raddr),
      .cone_x       (cone_x),
      .cone_z       (cone_z),
      .cone_nx      (cone_nx),
      .cone_nz      (cone_nz)
  );

  hbf_ctl_span_cone u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .kind         (kind),
      .probe        (probe),
      .lane_elements(lane_elements),
      .scale        (scale),
      .dir_cos      (dir_cos),
      .center_z     (center_z),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_line     (req_line),
      .req_depth    (req_depth),
      .req_tag      (req_tag),
      .element_re   (cone_re),
      .element_raddr(cone_raddr),
      .element_x    (cone_x),
      .element_z    (cone_z),
      .element_nx   (cone_nx),
      .element_nz   (cone_nz),
      .dir_valid    (dir_valid),
      .dir_tag      (dir_tag),
      .dir_low      (dir_low),
      .dir_high     (dir_high)
  );

  // the unit's own checker, with requests that are never withdrawn
  hbf_ctl_span_cone_chk u_cone_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .lane_elements(lane_elements),
      .walk_stop    (1'b0),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_line     (req_line),
      .req_depth    (req_depth),
      .req_tag      (req_tag),
      .loop_valid   (u_dut.valid[CONE_LOOP-1]),
      .eval_valid   (u_dut.eval_valid),
      .dir_valid    (dir_valid),
      .dir_low      (dir_low),
      .dir_high     (dir_high)
  );

  // clock and watchdog
  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog after %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // results in request order
  expect_t expected[$];

  always @(posedge clk) begin
    if (rst_n && dir_valid) begin
      if (expected.size() == 0) begin
        errors++;
        $display("ERROR result of line %0d with no request outstanding", dir_tag);
      end else begin
        expect_t want;

        want = expected.pop_front();
        compared++;
        if (event_results == 0) first_result = cycle;
        last_result = cycle;
        event_results++;
        if (dir_tag != line_t'(want.line) || int'(dir_low) != want.low || int'(dir_high) != want.high) begin
          errors++;
          if (errors <= 20) begin
            $display("ERROR line %0d depth %0d: range [%0d, %0d] tag %0d, expected [%0d, %0d]",
                     want.line, want.depth, dir_low, dir_high, dir_tag, want.low, want.high);
          end
        end
        if (want.low > want.high) begin
          empty_ranges++;
        end else if (want.low == 0 && want.high == int'(lane_elements) - 1) begin
          whole_ranges++;
        end else begin
          split_ranges++;
        end
      end
    end
  end

  task automatic table_load();
    int id;
    int index;
    int data;

    for (int i = 0; i < hbf_cone_table_words(); i++) begin
      hbf_cone_table_word(i, id, index, data);
      @(negedge clk);
      tbl_valid = 1'b1;
      tbl_id = table_e'(id);
      tbl_index = TBL_INDEX_W'(index);
      tbl_data = data;
    end
    @(negedge clk);
    tbl_valid = 1'b0;
  endtask

  // every line at every checkpoint of the event, with random gaps; inputs
  // change at the falling edge, where req_ready is settled
  // a reset after reset_after requests restarts the event in the first cycle
  // after it, beside a rewrite of the tables, which the reset returns to
  // their reset probe entries
  task automatic event_run(int lines, int gap_percent, int reset_after,
                           output longint unsigned busy_cycles);
    line_const_t line[MAX_LINES];
    longint unsigned started;

    for (int l = 0; l < lines; l++) begin
      longint origin_x;
      longint origin_z;
      longint dir_x;
      longint dir_z;
      longint s2;
      int focal_sample;
      int center0;
      int center_step;

      hbf_cone_line(l, origin_x, origin_z, dir_x, dir_z, s2, focal_sample, center0, center_step);
      line[l].origin_x = COORD_W'(origin_x);
      line[l].origin_z = COORD_W'(origin_z);
      line[l].dir_x = DIR_W'(dir_x);
      line[l].dir_z = DIR_W'(dir_z);
      line[l].s2 = S2_W'(s2);
      line[l].focal_sample = depth_t'(focal_sample);
      line[l].ap_center0 = 24'(center0);
      line[l].ap_center_step = 24'(center_step);
    end

    @(negedge clk);
    started = cycle;
    event_results = 0;
    for (int attempt = 0; attempt < ((reset_after > 0) ? 2 : 1); attempt++) begin
      int issued;

      issued = 0;
      for (int k = 0; k < hbf_cone_points(); k++) begin
        int n;

        n = hbf_cone_point(k);
        for (int l = 0; l < lines; l++) begin
          expect_t want;

          if (attempt == 0 && issued == reset_after && reset_after > 0) break;
          want.line  = l;
          want.depth = n;
          hbf_cone_expect(l, n, want.low, want.high);
          while (!(attempt == 1 && issued == 0) && $urandom_range(99) < gap_percent) begin
            req_valid = 1'b0;
            @(negedge clk);
          end
          req_valid = 1'b1;
          req_line  = line[l];
          req_depth = depth_t'(n);
          req_tag   = line_t'(l);
          while (!req_ready) @(negedge clk);
          expected.push_back(want);
          issued++;
          @(negedge clk);
        end
      end
      req_valid = 1'b0;

      if (attempt == 0 && reset_after > 0) begin
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        resets++;
        expected.delete();
        rst_n = 1'b1;
        if (!req_ready) begin
          errors++;
          $display("ERROR request not ready in the first cycle after reset");
        end
        fork
          table_load();
        join_none
      end
    end
    wait fork;

    for (int i = 0; i < DRAIN_CYCLES && expected.size() > 0; i++) @(posedge clk);
    busy_cycles = cycle - started;
    if (expected.size() > 0) begin
      errors++;
      $display("ERROR %0d results missing", expected.size());
      expected.delete();
    end
  endtask

  initial begin
    int events;
    int directed;
    int requests;
    longint unsigned busy_cycles;
    longint unsigned total_cycles;
    int total_requests;
    longint unsigned full_cycles;
    int full_ranges;
    int sizes[2];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("events=%d", events)) events = RANDOM_EVENTS;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    compared = 0;
    empty_ranges = 0;
    whole_ranges = 0;
    split_ranges = 0;
    resets = 0;
    total_cycles = 0;
    total_requests = 0;
    full_cycles = 0;
    full_ranges = 0;
    sizes = '{0, 0};
    tbl_valid = 1'b0;
    tbl_id = TBL_ELEMENT;
    tbl_index = '0;
    tbl_data = '0;
    probe = '0;
    lane_elements = '0;
    scale = '0;
    dir_cos = '0;
    center_z = '0;
    req_valid = 1'b0;
    req_line = '0;
    req_depth = '0;
    req_tag = '0;
    rst_n = 1'b0;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;

    directed = hbf_cone_directed();
    for (int index = 0; index < directed + events; index++) begin
      int channels;
      int lines;
      int probe_index;
      int tx_mode;
      longint scale_value;
      int dir_cos_value;
      longint center_value;
      int capped;

      channels = (index < directed || index % 2 == 0) ? 128 : 32;
      lines = hbf_cone_event(seed, index, channels);
      table_load();
      hbf_cone_constants(probe_index, tx_mode, scale_value, dir_cos_value, center_value);
      probe = 2'(probe_index);
      @(negedge clk);
      capped = (count > 8'd128) ? 128 : int'(count);
      lane_elements = 8'((capped < channels) ? capped : channels);
      scale = SCALE_W'(scale_value);
      dir_cos = 16'(dir_cos_value);
      center_z = COORD_W'(center_value);

      requests = lines * hbf_cone_points();
      event_run(lines, (index % 3 == 0) ? 0 : 30, (index == directed + 1) ? requests / 2 : 0,
                busy_cycles);
      if (index % 3 == 0 && index != directed + 1) begin
        total_cycles += busy_cycles;
        total_requests += requests;
        if (requests > CONE_LOOP) begin
          full_cycles += last_result - first_result;
          full_ranges += event_results - 1;
        end
      end
      sizes[channels == 128 ? 0 : 1]++;
      $display("event %0d: kind %0d, %0d channels, %0d elements, mode %0d, %0d lines, %0d checkpoints, %0d cycles",
               index, kind, channels, lane_elements, tx_mode, lines, hbf_cone_points(), busy_cycles);
    end

    $display("%0d ranges compared (%0d empty, %0d whole array, %0d partial), %0d events at 128 and %0d at 32 channels",
             compared, empty_ranges, whole_ranges, split_ranges, sizes[0], sizes[1]);
    if (total_requests > 0 && full_ranges > 0) begin
      $display("back-to-back requests: %0d in %0d cycles, %0.2f cycles per line and checkpoint",
               total_requests, total_cycles, real'(total_cycles) / real'(total_requests));
      $display("events of more than %0d requests: %0d ranges after the first in %0d cycles, %0.2f cycles each",
               CONE_LOOP, full_ranges, full_cycles, real'(full_cycles) / real'(full_ranges));
    end
    $display("%0d reset in mid-traffic", resets);
    if (compared == 0 || empty_ranges == 0 || split_ranges == 0 || resets == 0) begin
      errors++;
      $display("ERROR the run compared no range of some kind");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR %0d mismatches", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
