module hbf_tb_ctl_span;

  import hbf_pkg::*;
  import hbf_geom_pkg::*;
  import hbf_ctl_span_pkg::*;
  import hbf_ctl_span_cone_pkg::*;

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
  import "DPI-C" function longint span_tb_line_field(
    int line,
    int field
  );
  import "DPI-C" function longint span_tb_event_field(int field);
  import "DPI-C" function void span_tb_station(
    int line,
    int n
  );
  import "DPI-C" function longint span_tb_station_field(int field);
  import "DPI-C" function int span_tb_interval(
    int line,
    int k
  );
  import "DPI-C" function longint span_tb_interval_field(int field);
  import "DPI-C" function longint span_tb_end_field(
    int side,
    int field
  );
  import "DPI-C" function int span_tb_lane_elements();
  import "DPI-C" function longint span_tb_surface();
  import "DPI-C" function int span_tb_kind();
  import "DPI-C" function longint span_tb_end_value(
    int side,
    int field
  );
  import "DPI-C" function int span_tb_probe();
  import "DPI-C" function longint span_tb_rule(int field);
  import "DPI-C" function longint span_tb_setup(
    int line,
    int field
  );
  import "DPI-C" function int span_tb_fs_khz();
  import "DPI-C" function longint span_tb_speed(
    int line,
    int field
  );
  import "DPI-C" function int span_tb_delay_offset();
  import "DPI-C" function longint span_tb_scale();
  import "DPI-C" function int span_tb_element_word(
    int probe,
    int element,
    int word
  );

  localparam int unsigned WATCHDOG = 20_000_000;
  localparam int RANDOM_EVENTS = 2000;
  localparam int LINE_SPACING = 24;
  localparam int STATION_POINTS = 8;
  localparam int STATION_FIELDS = 7;
  localparam int SET_INTERVALS = 16;
  localparam int SET_FIELDS = 10;
  localparam int BOUND_EVENTS = 600;
  localparam int STREAM_EVENTS = 200;
  localparam int NAMED = 1_000_000;
  localparam int NAMED_CASES = 6;
  localparam int unsigned SPAN_VALUE_W = VALUE_W - 13;
  localparam int unsigned SCHEDULE_W = 64;
  localparam int BOUND_WORK = 4000;
  localparam int BOUND_LATENCY = 8;
  localparam longint RATE_LIMIT_KHZ = 40984;
  localparam longint LAG_ROW = RATE_LIMIT_KHZ * 16384;
  localparam int REASON_SPAN = 10;
  localparam int REASON_LAG = 11;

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

  // stations
  logic base_start;
  logic station_req;
  logic station_ready;
  line_const_t station_line;
  depth_t station_depth;
  line_t station_tag;
  logic root_valid;
  logic [ROOT_IN_W-1:0] root_operand;
  root_tag_t root_tag;
  logic result_valid;
  logic [ROOT_W-1:0] result_root;
  logic [$bits(root_tag_t)-1:0] result_bits;
  logic station_valid;
  station_t station;
  logic signed [DIR_W-1:0] tx_sine;
  logic signed [DIR_W-1:0] tx_cosine;
  logic signed [COORD_W-1:0] source_x;
  logic signed [COORD_W-1:0] source_z;
  logic signed [COORD_W-1:0] origin_x;
  logic signed [COORD_W-1:0] center_z;

  hbf_ctl_span_station u_station (
      .clk          (clk),
      .rst_n        (rst_n),
      .tx_mode      (tx_mode),
      .elements     (elements),
      .half_step    (line_half),
      .tx_sine      (tx_sine),
      .tx_cosine    (tx_cosine),
      .source_x     (source_x),
      .source_z     (source_z),
      .origin_x     (origin_x),
      .center_z     (center_z),
      .base_start   (base_start),
      .req_valid    (station_req),
      .req_ready    (station_ready),
      .req_line     (station_line),
      .req_depth    (station_depth),
      .req_tag      (station_tag),
      .root_valid   (root_valid),
      .root_operand (root_operand),
      .root_tag     (root_tag),
      .result_valid (result_valid),
      .result_root  (result_root),
      .result_tag   (root_tag_t'(result_bits)),
      .station_valid(station_valid),
      .station      (station)
  );

  hbf_geom_sqrt #(
      .IN_W (ROOT_IN_W),
      .TAG_W($bits(root_tag_t))
  ) u_sqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (root_valid),
      .operand  (root_operand),
      .in_tag   (root_tag),
      .out_valid(result_valid),
      .root     (result_root),
      .out_tag  (result_bits)
  );

  // interval sets and sags
  logic set_req;
  station_t set_ends[2];
  logic signed [CONE_INDEX_W-1:0] set_cone_low[2];
  logic signed [CONE_INDEX_W-1:0] set_cone_high[2];
  depth_t set_span;
  logic set_before_focal;
  logic signed [DIR_W-1:0] set_dir_x;
  logic signed [DIR_W-1:0] set_dir_z;
  logic [SPEED_W-1:0] set_speed2;
  logic [SPEED_ROOT_W-1:0] set_speed_root;
  logic [7:0] lane_elements;
  logic signed [COORD_W-1:0] surface_z;
  probe_kind_e kind;
  logic set_valid;
  interval_set_t set;

  hbf_ctl_span_sets u_sets (
      .clk             (clk),
      .rst_n           (rst_n),
      .kind            (kind),
      .tx_mode         (tx_mode),
      .lane_elements   (lane_elements),
      .source_x        (source_x),
      .source_z        (source_z),
      .center_z        (center_z),
      .surface_z       (surface_z),
      .req_valid       (set_req),
      .req_first       (set_ends[0]),
      .req_last        (set_ends[1]),
      .req_cone_low    (set_cone_low),
      .req_cone_high   (set_cone_high),
      .req_span        (set_span),
      .req_before_focal(set_before_focal),
      .req_dir_x       (set_dir_x),
      .req_dir_z       (set_dir_z),
      .req_speed2      (set_speed2),
      .req_speed_root  (set_speed_root),
      .set_valid       (set_valid),
      .set             (set)
  );

  // delay bounds at the interval ends
  logic [1:0] probe;
  logic [SCALE_W-1:0] scale;
  logic ends_req;
  logic ends_ready;
  logic element_re;
  logic [$clog2(PROBES*MAX_ELEMENTS)-1:0] element_raddr;
  pos_t element_x;
  pos_t element_z;
  logic ends_root_valid;
  logic [ROOT_IN_W-1:0] ends_root_operand;
  root_tag_t ends_root_tag;
  logic ends_result_valid;
  logic [ROOT_W-1:0] ends_result_root;
  logic [$bits(root_tag_t)-1:0] ends_result_bits;
  logic end_valid;
  line_end_t line_end;

  hbf_ctl_span_ends u_ends (
      .clk          (clk),
      .rst_n        (rst_n),
      .kind         (kind),
      .probe        (probe),
      .scale        (scale),
      .center_z     (center_z),
      .surface_z    (surface_z),
      .req_valid    (ends_req),
      .req_ready    (ends_ready),
      .req_first    (set_ends[0]),
      .req_last     (set_ends[1]),
      .req_set      (set),
      .element_re   (element_re),
      .element_raddr(element_raddr),
      .element_x    (element_x),
      .element_z    (element_z),
      .root_valid   (ends_root_valid),
      .root_operand (ends_root_operand),
      .root_tag     (ends_root_tag),
      .result_valid (ends_result_valid),
      .result_root  (ends_result_root),
      .result_tag   (root_tag_t'(ends_result_bits)),
      .end_valid    (end_valid),
      .line_end     (line_end)
  );

  hbf_geom_sqrt #(
      .IN_W (ROOT_IN_W),
      .TAG_W($bits(root_tag_t))
  ) u_ends_sqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ends_root_valid),
      .operand  (ends_root_operand),
      .in_tag   (ends_root_tag),
      .out_valid(ends_result_valid),
      .root     (ends_result_root),
      .out_tag  (ends_result_bits)
  );

  // a second ends unit, fed from recorded sets as a stream
  logic stream_req;
  logic stream_ready;
  station_t stream_first;
  station_t stream_last;
  interval_set_t stream_set;
  logic stream_element_re;
  logic [$clog2(PROBES*MAX_ELEMENTS)-1:0] stream_element_raddr;
  pos_t stream_element_x;
  pos_t stream_element_z;
  logic stream_root_valid;
  logic [ROOT_IN_W-1:0] stream_root_operand;
  root_tag_t stream_root_tag;
  logic stream_result_valid;
  logic [ROOT_W-1:0] stream_result_root;
  logic [$bits(root_tag_t)-1:0] stream_result_bits;
  logic stream_end_valid;
  line_end_t stream_end;

  hbf_ctl_span_ends u_stream_ends (
      .clk          (clk),
      .rst_n        (rst_n),
      .kind         (kind),
      .probe        (probe),
      .scale        (scale),
      .center_z     (center_z),
      .surface_z    (surface_z),
      .req_valid    (stream_req),
      .req_ready    (stream_ready),
      .req_first    (stream_first),
      .req_last     (stream_last),
      .req_set      (stream_set),
      .element_re   (stream_element_re),
      .element_raddr(stream_element_raddr),
      .element_x    (stream_element_x),
      .element_z    (stream_element_z),
      .root_valid   (stream_root_valid),
      .root_operand (stream_root_operand),
      .root_tag     (stream_root_tag),
      .result_valid (stream_result_valid),
      .result_root  (stream_result_root),
      .result_tag   (root_tag_t'(stream_result_bits)),
      .end_valid    (stream_end_valid),
      .line_end     (stream_end)
  );

  hbf_geom_sqrt #(
      .IN_W (ROOT_IN_W),
      .TAG_W($bits(root_tag_t))
  ) u_stream_sqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stream_root_valid),
      .operand  (stream_root_operand),
      .in_tag   (stream_root_tag),
      .out_valid(stream_result_valid),
      .root     (stream_result_root),
      .out_tag  (stream_result_bits)
  );

  always @(posedge clk) begin
    if (stream_element_re) begin
      stream_element_x <= pos_t'(span_tb_element_word(
          int'(stream_element_raddr) / MAX_ELEMENTS, int'(stream_element_raddr) % MAX_ELEMENTS, 0
      ));
      stream_element_z <= pos_t'(span_tb_element_word(
          int'(stream_element_raddr) / MAX_ELEMENTS, int'(stream_element_raddr) % MAX_ELEMENTS, 1
      ));
    end
  end

  // element table of the model, read one cycle after the address
  always @(posedge clk) begin
    if (element_re) begin
      element_x <= pos_t'(span_tb_element_word(
          int'(element_raddr) / MAX_ELEMENTS, int'(element_raddr) % MAX_ELEMENTS, 0
      ));
      element_z <= pos_t'(span_tb_element_word(
          int'(element_raddr) / MAX_ELEMENTS, int'(element_raddr) % MAX_ELEMENTS, 1
      ));
    end
  end

  // span and lag over the intervals
  logic bound_start;
  logic [SLOT_W:0] per_engine;
  logic [15:0] fs_khz;
  logic [7:0] entry_step;
  logic signed [15:0] delay_offset;
  logic bound_line_valid;
  line_t bound_line;
  logic signed [DELAY_W-1:0] bound_first_bound;
  depth_t bound_focal_sample;
  logic [DELAY_W-1:0] bound_focal_jump;
  depth_t first_depth;
  depth_t last_depth;
  logic bound_close;
  logic bound_busy;
  logic bound_valid;
  logic [1:0] span_any;
  logic [SPAN_VALUE_W-1:0] span_value[2];
  logic span_fail;
  logic lag_fail;
  logic signed [SCHEDULE_W-1:0] lag_behind[2];

  hbf_ctl_span_bound u_bound (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (bound_start),
      .tx_mode          (tx_mode),
      .per_engine       (per_engine),
      .fs_khz           (fs_khz),
      .entry_step       (entry_step),
      .delay_offset     (delay_offset),
      .line_valid       (bound_line_valid),
      .line_index       (bound_line),
      .line_first_bound (bound_first_bound),
      .line_focal_sample(bound_focal_sample),
      .line_focal_jump  (bound_focal_jump),
      .first_depth      (first_depth),
      .last_depth       (last_depth),
      .end_valid        (end_valid),
      .line_end         (line_end),
      .close            (bound_close),
      .busy             (bound_busy),
      .result_valid     (bound_valid),
      .span_any         (span_any),
      .span_value       (span_value),
      .span_fail        (span_fail),
      .lag_fail         (lag_fail),
      .lag_behind       (lag_behind)
  );

  // line setup: first window end, focal jump and speed
  logic setup_req;
  logic setup_ready;
  line_const_t setup_line;
  line_t setup_tag;
  logic setup_element_re;
  logic [$clog2(PROBES*MAX_ELEMENTS)-1:0] setup_element_raddr;
  pos_t setup_element_x;
  pos_t setup_element_z;
  logic setup_root_valid;
  logic [ROOT_IN_W-1:0] setup_root_operand;
  root_tag_t setup_root_tag;
  logic setup_result_valid;
  logic [ROOT_W-1:0] setup_result_root;
  logic [$bits(root_tag_t)-1:0] setup_result_bits;
  logic setup_valid;
  line_bounds_t setup;

  hbf_ctl_span_setup u_setup (
      .clk          (clk),
      .rst_n        (rst_n),
      .tx_mode      (tx_mode),
      .probe        (probe),
      .samples      (samples),
      .lane_elements(lane_elements),
      .scale        (scale),
      .tx_sine      (tx_sine),
      .tx_cosine    (tx_cosine),
      .source_x     (source_x),
      .source_z     (source_z),
      .origin_x     (origin_x),
      .delay_offset (delay_offset),
      .req_valid    (setup_req),
      .req_ready    (setup_ready),
      .req_line     (setup_line),
      .req_tag      (setup_tag),
      .element_re   (setup_element_re),
      .element_raddr(setup_element_raddr),
      .element_x    (setup_element_x),
      .element_z    (setup_element_z),
      .root_valid   (setup_root_valid),
      .root_operand (setup_root_operand),
      .root_tag     (setup_root_tag),
      .result_valid (setup_result_valid),
      .result_root  (setup_result_root),
      .result_tag   (root_tag_t'(setup_result_bits)),
      .setup_valid  (setup_valid),
      .setup        (setup)
  );

  hbf_geom_sqrt #(
      .IN_W (ROOT_IN_W),
      .TAG_W($bits(root_tag_t))
  ) u_setup_sqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (setup_root_valid),
      .operand  (setup_root_operand),
      .in_tag   (setup_root_tag),
      .out_valid(setup_result_valid),
      .root     (setup_result_root),
      .out_tag  (setup_result_bits)
  );

  always @(posedge clk) begin
    if (setup_element_re) begin
      setup_element_x <= pos_t'(span_tb_element_word(
          int'(setup_element_raddr) / MAX_ELEMENTS, int'(setup_element_raddr) % MAX_ELEMENTS, 0
      ));
      setup_element_z <= pos_t'(span_tb_element_word(
          int'(setup_element_raddr) / MAX_ELEMENTS, int'(setup_element_raddr) % MAX_ELEMENTS, 1
      ));
    end
  end

  int failures;
  int setups_checked;
  int bounds_checked;
  int refused_span;
  int refused_lag;
  int ends_checked;
  int stations_checked;
  int sets_checked;
  int points_checked;
  int events_checked;

  task automatic check_depths(input int index, output int count);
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

  // stations of every line at a few of the checkpoints, in request order
  task automatic check_stations(input int index, input int count);
    int lines;
    int stride;
    int requests[$];
    int outputs;

    lines  = span_tb_lines();
    stride = (count + STATION_POINTS - 1) / STATION_POINTS;
    for (int k = 0; k < count; k += stride) begin
      for (int l = 0; l < lines; l++) requests.push_back(k * MAX_LINES + l);
    end
    origin_x  = COORD_W'(span_tb_event_field(0));
    source_x  = COORD_W'(span_tb_event_field(1));
    source_z  = COORD_W'(span_tb_event_field(2));
    center_z  = COORD_W'(span_tb_event_field(3));
    tx_sine   = DIR_W'(span_tb_event_field(4));
    tx_cosine = DIR_W'(span_tb_event_field(5));
    @(negedge clk);
    base_start = 1'b1;
    @(negedge clk);
    base_start = 1'b0;
    repeat (4) @(negedge clk);
    outputs = 0;
    fork
      begin
        foreach (requests[r]) begin
          int l;
          l = requests[r] % MAX_LINES;
          station_req = 1'b1;
          station_depth = depth_t'(span_tb_point(requests[r] / MAX_LINES));
          station_tag = line_t'(l);
          station_line.origin_x = COORD_W'(span_tb_line_field(l, 0));
          station_line.origin_z = COORD_W'(span_tb_line_field(l, 1));
          station_line.dir_x = DIR_W'(span_tb_line_field(l, 2));
          station_line.dir_z = DIR_W'(span_tb_line_field(l, 3));
          station_line.s2 = S2_W'(span_tb_line_field(l, 4));
          station_line.focal_sample = depth_t'(span_tb_line_field(l, 5));
          station_line.ap_center0 = 24'(span_tb_line_field(l, 6));
          station_line.ap_center_step = 24'(span_tb_line_field(l, 7));
          @(posedge clk);
          while (!station_ready) @(posedge clk);
          @(negedge clk);
          station_req = 1'b0;
        end
      end
      begin
        while (outputs < requests.size()) begin
          @(posedge clk);
          if (station_valid) begin
            longint got[STATION_FIELDS];
            int l;
            int n;
            l = requests[outputs] % MAX_LINES;
            n = span_tb_point(requests[outputs] / MAX_LINES);
            span_tb_station(l, n);
            got[0] = longint'(station.point_x);
            got[1] = longint'(station.point_z);
            got[2] = longint'(station.transmit);
            got[3] = longint'({1'b0, station.source});
            got[4] = longint'(station.aperture_low);
            got[5] = longint'(station.aperture_high);
            got[6] = longint'(station.radial);
            if (int'(station.line) != l) begin
              failures++;
              if (failures <= 10)
                $display("event %0d: station of line %0d, expected %0d", index, station.line, l);
            end
            for (int f = 0; f < STATION_FIELDS; f++) begin
              if (got[f] != span_tb_station_field(f)) begin
                failures++;
                if (failures <= 10) begin
                  $display("event %0d, line %0d, depth %0d: station field %0d is %0d, expected %0d",
                           index, l, n, f, got[f], span_tb_station_field(f));
                end
              end
            end
            stations_checked++;
            outputs++;
          end
        end
      end
    join
  endtask

  // inputs of the sets unit for line l over interval k
  function automatic void load_set(input int l, input int k, input int count);
    int last;
    last = (k + 1 < count) ? k + 1 : k;
    set_span = depth_t'(span_tb_interval(l, k));
    for (int side = 0; side < 2; side++) begin
      set_ends[side].line = line_t'(l);
      set_ends[side].point_x = POINT_W'(span_tb_end_field(side, 0));
      set_ends[side].point_z = POINT_W'(span_tb_end_field(side, 1));
      set_ends[side].transmit = SPAN_AXIS_W'(span_tb_end_field(side, 2));
      set_ends[side].source = ROOT_W'(span_tb_end_field(side, 3));
      set_ends[side].aperture_low = END_W'(span_tb_end_field(side, 4));
      set_ends[side].aperture_high = END_W'(span_tb_end_field(side, 5));
      set_ends[side].radial = SPAN_AXIS_W'(span_tb_end_field(side, 6));
      set_cone_low[side] = CONE_INDEX_W'(span_tb_end_field(side, 7));
      set_cone_high[side] = CONE_INDEX_W'(span_tb_end_field(side, 8));
    end
    set_before_focal = span_tb_point(last) < int'(span_tb_line_field(l, 5));
    set_dir_x = DIR_W'(span_tb_line_field(l, 2));
    set_dir_z = DIR_W'(span_tb_line_field(l, 3));
    set_speed2 = SPEED_W'(span_tb_interval_field(10));
    set_speed_root = SPEED_ROOT_W'(span_tb_interval_field(11));
  endfunction

  // the prototype's ends of the interval just loaded: six values, then the flags
  function automatic void push_end(ref longint expected[$]);
    for (int side = 0; side < 2; side++) begin
      for (int f = 0; f < 3; f++) expected.push_back(span_tb_end_value(side, f));
    end
    expected.push_back(span_tb_interval_field(4));
    expected.push_back(span_tb_interval_field(5));
  endfunction

  // an end of an ends unit against the next one pushed by push_end
  function automatic void compare_end(input int index, input int label, input line_end_t word,
                                      ref longint expected[$], input string unit);
    longint got[6];
    longint want[6];
    longint counted;
    longint weighted;
    if (expected.size() == 0) $fatal(1, "event %0d: %send without a request", index, unit);
    for (int f = 0; f < 6; f++) want[f] = expected.pop_front();
    counted  = expected.pop_front();
    weighted = expected.pop_front();
    for (int side = 0; side < 2; side++) begin
      got[3*side]   = longint'(word.counted_high[side]);
      got[3*side+1] = longint'(word.weighted_high[side]);
      got[3*side+2] = longint'(word.weighted_low[side]);
    end
    if (longint'(word.counted) != counted || longint'(word.weighted) != weighted) begin
      failures++;
      if (failures <= 10) begin
        $display("event %0d, interval %0d, line %0d: %send flags differ", index,
                 label / MAX_LINES, label % MAX_LINES, unit);
      end
    end
    for (int f = 0; f < 6; f++) begin
      if ((f % 3 == 0 && counted == 0) || (f % 3 != 0 && weighted == 0)) continue;
      if (got[f] != want[f]) begin
        failures++;
        if (failures <= 10) begin
          $display("event %0d, interval %0d, line %0d: %send value %0d is %0d, expected %0d",
                   index, label / MAX_LINES, label % MAX_LINES, unit, f, got[f], want[f]);
        end
      end
    end
  endfunction

  // sets and sags of every line over a few intervals, one request a cycle
  task automatic check_sets(input int index, input int count);
    int lines;
    int stride;
    longint expected[$];
    int labels[$];
    int outputs;
    int requests;

    lines = span_tb_lines();
    stride = (count + SET_INTERVALS - 1) / SET_INTERVALS;
    lane_elements = 8'(span_tb_lane_elements());
    surface_z = COORD_W'(span_tb_surface());
    kind = probe_kind_e'(span_tb_kind());
    requests = 0;
    outputs = 0;
    fork
      begin
        for (int k = 0; k < count; k += stride) begin
          for (int l = 0; l < lines; l++) begin
            load_set(l, k, count);
            for (int f = 0; f < SET_FIELDS; f++) expected.push_back(span_tb_interval_field(f));
            labels.push_back(k * MAX_LINES + l);
            set_req = 1'b1;
            requests++;
            @(negedge clk);
            set_req = 1'b0;
          end
        end
      end
      begin
        forever begin
          @(posedge clk);
          if (set_valid) begin
            longint got[SET_FIELDS];
            longint row[SET_FIELDS];
            for (int f = 0; f < SET_FIELDS; f++) row[f] = expected.pop_front();
            got[0] = longint'(set.counted_low);
            got[1] = longint'(set.counted_high);
            got[2] = longint'(set.weighted_low);
            got[3] = longint'(set.weighted_high);
            got[4] = longint'(set.counted);
            got[5] = longint'(set.weighted);
            got[6] = longint'(set.on_array[0]);
            got[7] = longint'(set.on_array[1]);
            got[8] = longint'(set.sag_high);
            got[9] = longint'(set.sag_low);
            for (int f = 0; f < SET_FIELDS; f++) begin
              // the sets past an empty one are free
              if ((f >= 2 && f <= 3 && row[5] == 0) || (f <= 1 && row[4] == 0)) continue;
              if (got[f] != row[f]) begin
                failures++;
                if (failures <= 10) begin
                  $display("event %0d, interval %0d, line %0d: set field %0d is %0d, expected %0d",
                           index, labels[outputs] / MAX_LINES, labels[outputs] % MAX_LINES, f,
                           got[f], row[f]);
                end
              end
            end
            sets_checked++;
            outputs++;
          end
          if (outputs == requests && expected.size() == 0 && !set_req) begin
            repeat (8) @(posedge clk);
            if (set_valid) $fatal(1, "event %0d: a set without a request", index);
            break;
          end
        end
      end
    join
  endtask

  // delay bounds of both interval ends, from the sets unit's output
  task automatic check_ends(input int index, input int count);
    int lines;
    int stride;
    longint expected[$];
    int labels[$];
    int requests;
    int outputs;
    logic done;

    lines = span_tb_lines();
    stride = (count + SET_INTERVALS - 1) / SET_INTERVALS;
    probe = 2'(span_tb_probe());
    scale = SCALE_W'(span_tb_scale());
    requests = 0;
    outputs = 0;
    done = 1'b0;
    fork
      begin
        for (int k = 0; k < count; k += stride) begin
          for (int l = 0; l < lines; l++) begin
            load_set(l, k, count);
            push_end(expected);
            labels.push_back(k * MAX_LINES + l);
            set_req = 1'b1;
            @(negedge clk);
            set_req = 1'b0;
            while (!set_valid) @(negedge clk);
            ends_req = 1'b1;
            @(posedge clk);
            while (!ends_ready) @(posedge clk);
            @(negedge clk);
            ends_req = 1'b0;
            requests++;
          end
        end
        done = 1'b1;
      end
      begin
        forever begin
          @(posedge clk);
          if (end_valid) begin
            compare_end(index, labels[outputs], line_end, expected, "");
            ends_checked++;
            outputs++;
          end
          if (done && outputs == requests) break;
        end
      end
    join
  endtask

  // the whole chain from the stations on, against the prototype's span, lag
  // and verdict
  task automatic check_bound(input int index, input int count);
    int lines;
    int intervals;
    longint span;
    longint lag;
    int reason;

    lines = span_tb_lines();
    intervals = (count > 1) ? count - 1 : 1;
    probe = 2'(span_tb_probe());
    scale = SCALE_W'(span_tb_scale());
    per_engine = (SLOT_W + 1)'((lines + int'(ENGINES) - 1) / int'(ENGINES));
    fs_khz = 16'(span_tb_fs_khz());
    entry_step = 8'(span_tb_setup(0, 2));
    delay_offset = 16'(span_tb_delay_offset());
    @(negedge clk);
    bound_start = 1'b1;
    @(negedge clk);
    bound_start = 1'b0;
    for (int l = 0; l < lines; l++) begin
      bound_line_valid = 1'b1;
      bound_line = line_t'(l);
      bound_first_bound = DELAY_W'(span_tb_setup(l, 0));
      bound_focal_jump = DELAY_W'(span_tb_setup(l, 1));
      bound_focal_sample = depth_t'(span_tb_line_field(l, 5));
      @(negedge clk);
    end
    bound_line_valid = 1'b0;
    span = -1;
    lag = -1;
    reason = 0;
    for (int k = 0; k < intervals; k++) begin
      int last;
      int received;
      last = (k + 1 < count) ? k + 1 : k;
      first_depth = depth_t'(span_tb_point(k));
      last_depth = depth_t'(span_tb_point(last));
      received = 0;
      for (int l = 0; l < lines; l++) begin
        load_set(l, k, count);
        set_req = 1'b1;
        @(negedge clk);
        set_req = 1'b0;
        while (!set_valid) @(negedge clk);
        ends_req = 1'b1;
        @(posedge clk);
        while (!ends_ready) begin
          if (end_valid) received++;
          @(posedge clk);
        end
        if (end_valid) received++;
        @(negedge clk);
        ends_req = 1'b0;
      end
      while (received < lines) begin
        @(posedge clk);
        if (end_valid) received++;
      end
      @(negedge clk);
      bound_close = 1'b1;
      @(negedge clk);
      bound_close = 1'b0;
      for (int wait_cycles = 0; !bound_valid; wait_cycles++) begin
        if (wait_cycles == BOUND_LATENCY) $fatal(1, "event %0d: no result of interval %0d", index, k);
        @(negedge clk);
      end
      for (int side = 0; side < 2; side++) begin
        if (span_any[side]) begin
          longint behind;
          longint rows;
          behind = longint'(lag_behind[side]);
          rows   = (behind >= 0) ? (behind + LAG_ROW - 1) / LAG_ROW : -((-behind) / LAG_ROW);
          if (longint'(span_value[side]) > span) span = longint'(span_value[side]);
          if (rows + 9 > lag) lag = rows + 9;
        end
      end
      if (reason == 0 && span_fail) reason = REASON_SPAN;
      if (reason == 0 && lag_fail) reason = REASON_LAG;
    end
    if (span != span_tb_rule(0) || lag != span_tb_rule(1)) begin
      failures++;
      if (failures <= 10) begin
        $display("event %0d: span %0d lag %0d, the prototype gives %0d and %0d", index, span, lag,
                 span_tb_rule(0), span_tb_rule(1));
      end
    end
    // the prototype names the span before the lag over the whole entry
    if ((span_tb_rule(
            2
        ) == REASON_SPAN) != (span > 2048) || (span_tb_rule(
            2
        ) != 0) != (reason != 0)) begin
      failures++;
      if (failures <= 10) begin
        $display("event %0d: reason %0d, the prototype gives %0d", index, reason, span_tb_rule(2));
      end
    end
    if (reason == REASON_SPAN) refused_span++;
    if (reason == REASON_LAG) refused_lag++;
    bounds_checked++;
  endtask

  // setup values of every line, one request after another
  task automatic check_setup(input int index);
    int   lines;
    int   outputs;
    logic done;

    lines = span_tb_lines();
    probe = 2'(span_tb_probe());
    scale = SCALE_W'(span_tb_scale());
    lane_elements = 8'(span_tb_lane_elements());
    delay_offset = 16'(span_tb_delay_offset());
    origin_x = COORD_W'(span_tb_event_field(0));
    source_x = COORD_W'(span_tb_event_field(1));
    source_z = COORD_W'(span_tb_event_field(2));
    tx_sine = DIR_W'(span_tb_event_field(4));
    tx_cosine = DIR_W'(span_tb_event_field(5));
    outputs = 0;
    done = 1'b0;
    @(negedge clk);
    fork
      begin
        for (int l = 0; l < lines; l++) begin
          setup_req = 1'b1;
          setup_tag = line_t'(l);
          setup_line.origin_x = COORD_W'(span_tb_line_field(l, 0));
          setup_line.origin_z = COORD_W'(span_tb_line_field(l, 1));
          setup_line.dir_x = DIR_W'(span_tb_line_field(l, 2));
          setup_line.dir_z = DIR_W'(span_tb_line_field(l, 3));
          setup_line.s2 = S2_W'(span_tb_line_field(l, 4));
          setup_line.focal_sample = depth_t'(span_tb_line_field(l, 5));
          setup_line.ap_center0 = 24'(span_tb_line_field(l, 6));
          setup_line.ap_center_step = 24'(span_tb_line_field(l, 7));
          while (!setup_ready) @(negedge clk);
          @(negedge clk);
          setup_req = 1'b0;
        end
        done = 1'b1;
      end
      begin
        while (outputs < lines) begin
          @(negedge clk);
          if (setup_valid) begin
            longint got[4];
            longint want[4];
            int l;
            l = int'(setup.line);
            got[0] = longint'(setup.first_bound);
            got[1] = longint'(setup.focal_jump);
            got[2] = longint'(setup.speed2);
            got[3] = longint'(setup.speed_root);
            want[0] = span_tb_setup(l, 0);
            want[1] = span_tb_setup(l, 1);
            want[2] = span_tb_speed(l, 0);
            want[3] = span_tb_speed(l, 1);
            if (l != outputs) begin
              failures++;
              if (failures <= 10)
                $display("event %0d: setup of line %0d, expected %0d", index, l, outputs);
            end
            for (int f = 0; f < 4; f++) begin
              if (got[f] != want[f]) begin
                failures++;
                if (failures <= 10) begin
                  $display("event %0d, line %0d: setup field %0d is %0d, expected %0d", index, l,
                           f, got[f], want[f]);
                end
              end
            end
            setups_checked++;
            outputs++;
          end
        end
      end
    join
  endtask

  // Sets of every line over every interval, recorded from the sets unit and
  // then sent to the second ends unit as one stream. With idle set to zero
  // a request waits only for req_ready, and otherwise a gap of up to three
  // cycles follows a request with that chance in percent.
  int streams_checked;
  int stream_ends_checked;
  int stream_stalls;

  task automatic check_stream(input int index, input int count, input int idle);
    int lines;
    int intervals;
    station_t firsts[$];
    station_t lasts[$];
    interval_set_t sets[$];
    longint expected[$];
    int labels[$];
    int outputs;
    logic done;

    lines = span_tb_lines();
    intervals = (count > 1) ? count - 1 : 1;
    tx_mode = tx_mode_e'(span_tb_tx_mode());
    probe = 2'(span_tb_probe());
    scale = SCALE_W'(span_tb_scale());
    lane_elements = 8'(span_tb_lane_elements());
    surface_z = COORD_W'(span_tb_surface());
    kind = probe_kind_e'(span_tb_kind());
    center_z = COORD_W'(span_tb_event_field(3));
    source_x = COORD_W'(span_tb_event_field(1));
    source_z = COORD_W'(span_tb_event_field(2));

    // record
    for (int k = 0; k < intervals; k++) begin
      for (int l = 0; l < lines; l++) begin
        load_set(l, k, count);
        push_end(expected);
        labels.push_back(k * MAX_LINES + l);
        set_req = 1'b1;
        @(negedge clk);
        set_req = 1'b0;
        while (!set_valid) @(negedge clk);
        firsts.push_back(set_ends[0]);
        lasts.push_back(set_ends[1]);
        sets.push_back(set);
      end
    end

    // replay
    outputs = 0;
    done = 1'b0;
    @(negedge clk);
    fork
      begin
        foreach (sets[r]) begin
          stream_req = 1'b1;
          stream_first = firsts[r];
          stream_last = lasts[r];
          stream_set = sets[r];
          @(posedge clk);
          while (!stream_ready) begin
            stream_stalls++;
            @(posedge clk);
          end
          @(negedge clk);
          if (idle > 0 && $urandom_range(0, 99) < idle) begin
            stream_req = 1'b0;
            repeat ($urandom_range(1, 3)) @(negedge clk);
          end
        end
        stream_req = 1'b0;
        done = 1'b1;
      end
      begin
        forever begin
          @(posedge clk);
          if (stream_end_valid) begin
            compare_end(index, labels[outputs], stream_end, expected, "streamed ");
            stream_ends_checked++;
            outputs++;
          end
          if (done && outputs == sets.size()) break;
        end
      end
    join
    repeat (40) begin
      @(posedge clk);
      if (stream_end_valid) $fatal(1, "event %0d: a streamed end without a request", index);
    end
    streams_checked++;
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
    base_start = 1'b0;
    station_req = 1'b0;
    station_line = '0;
    station_depth = '0;
    station_tag = '0;
    set_req = 1'b0;
    ends_req = 1'b0;
    bound_start = 1'b0;
    bound_line_valid = 1'b0;
    bound_close = 1'b0;
    stream_req = 1'b0;
    stream_first = '0;
    stream_last = '0;
    stream_set = '0;
    setup_req = 1'b0;
    setup_line = '0;
    setup_tag = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int i = 0; i < RANDOM_EVENTS; i++) begin
      int count;
      check_depths(i, count);
      check_stations(i, count);
      check_sets(i, count);
      check_ends(i, count);
      check_setup(i);
      if (i < BOUND_EVENTS && count * span_tb_lines() <= BOUND_WORK) check_bound(i, count);
    end

    // the quoted cases need the 128 elements of the full size
    if (GROUPS == 8) begin
      for (int i = NAMED; i < NAMED + NAMED_CASES; i++) begin
        int count;
        check_depths(i, count);
        check_stations(i, count);
        check_sets(i, count);
        check_ends(i, count);
        check_setup(i);
        check_bound(i, count);
        $display("case %0d: span %0d, lag %0d, reason %0d", i - NAMED, span_tb_rule(0),
                 span_tb_rule(1), span_tb_rule(2));
      end
    end

    // every interval of further random events as one stream, back to back and with gaps
    for (int i = 0; i < STREAM_EVENTS; i++) begin
      int count;
      count = span_tb_event(i);
      if (count * span_tb_lines() <= BOUND_WORK) check_stream(i, count, (i % 2 == 0) ? 0 : 30);
    end
    $display("streamed ends: %0d events, %0d ends compared, %0d cycles with req_ready low",
             streams_checked, stream_ends_checked, stream_stalls);
    if (streams_checked == 0 || stream_ends_checked == 0) $fatal(1, "no streamed ends compared");

    $display("checkpoints: %0d events, %0d checkpoints compared", events_checked, points_checked);
    $display("stations: %0d compared", stations_checked);
    $display("interval sets: %0d compared", sets_checked);
    $display("interval ends: %0d compared", ends_checked);
    $display("line setups: %0d compared", setups_checked);
    $display("events through the bound: %0d compared, %0d refused for the span, %0d for the lag",
             bounds_checked, refused_span, refused_lag);
    $display("%0d mismatches", failures);
    if (failures != 0) begin
      $display("TEST FAILED");
      $fatal(1, "checkpoint mismatches");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
