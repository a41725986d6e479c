module hbf_ctl_span_walk
  import hbf_pkg::*;
  import hbf_geom_pkg::*;
  import hbf_ctl_span_pkg::*;
  import hbf_ctl_span_cone_pkg::*;
#(
    localparam int unsigned ELEMENT_ADDR_W = $clog2(PROBES * MAX_ELEMENTS),
    localparam int unsigned LINE_ADDR_W = (MAX_LINES > 1) ? $clog2(MAX_LINES) : 1
) (
    input logic clk,
    input logic rst_n,

    // event constants, held for the walk of an entry
    input probe_kind_e kind,
    input logic [1:0] probe,
    input tx_mode_e tx_mode,
    input line_t last_line,
    input logic [7:0] elements,
    input logic [7:0] lane_elements,
    input logic [SCALE_W-1:0] scale,
    input logic [15:0] dir_cos,
    input logic [23:0] half_step,
    input logic signed [DIR_W-1:0] tx_sine,
    input logic signed [DIR_W-1:0] tx_cosine,
    input logic signed [COORD_W-1:0] source_x,
    input logic signed [COORD_W-1:0] source_z,
    input logic signed [COORD_W-1:0] origin_x,
    input logic signed [COORD_W-1:0] center_z,
    input logic signed [COORD_W-1:0] surface_z,

    // speed of every line, from the line setup
    input logic setup_valid,
    input line_bounds_t setup,

    input  logic start,
    input  logic stop,
    output logic busy,

    // the stations start once the line setups have left the square root
    input logic stations_start,

    // line constant port in use by the setup
    input logic line_hold,

    // checkpoints
    input  logic   point_valid,
    input  depth_t point,
    input  logic   point_last,
    output logic   advance,

    // line constants
    output logic line_re,
    output logic [LINE_ADDR_W-1:0] line_raddr,
    input line_const_t line_rdata,

    // element tables
    output logic element_re,
    output logic [ELEMENT_ADDR_W-1:0] element_raddr,
    input pos_t element_x,
    input pos_t element_z,
    output logic cone_re[CONE_READS],
    output logic [ELEMENT_ADDR_W-1:0] cone_raddr[CONE_READS],
    input pos_t cone_x[CONE_READS],
    input pos_t cone_z[CONE_READS],
    input logic signed [NORMAL_W-1:0] cone_nx[CONE_READS],
    input logic signed [NORMAL_W-1:0] cone_nz[CONE_READS],

    // square root shared with the line setup
    output logic root_valid,
    output logic [ROOT_IN_W-1:0] root_operand,
    output root_tag_t root_tag,
    input logic result_valid,
    input logic [ROOT_W-1:0] result_root,
    input root_tag_t result_tag,

    // the lines of every interval in order, then its close
    output logic end_valid,
    output line_end_t line_end,
    output depth_t first_depth,
    output depth_t last_depth,
    output logic close
);

  // The directivity loop holds CONE_LOOP requests, so up to ORDERS requests
  // and ranges are queued to keep it full. STATIONS covers the root latency
  // of the stations at the pace of the ends.
  localparam int unsigned ORDERS = 64;
  localparam int unsigned STATIONS = 4;
  localparam int unsigned ENDS = 8;
  localparam int unsigned ORDER_PTR_W = $clog2(ORDERS);
  localparam int unsigned STATION_PTR_W = $clog2(STATIONS);
  localparam int unsigned END_PTR_W = $clog2(ENDS);

  typedef struct packed {
    depth_t depth;
    logic   first;
    logic   last;
  } order_t;

  typedef struct packed {
    line_t line;
    logic signed [CONE_INDEX_W-1:0] low;
    logic signed [CONE_INDEX_W-1:0] high;
  } range_t;

  typedef struct packed {
    order_t order;
    range_t range;
    logic signed [DIR_W-1:0] dir_x;
    logic signed [DIR_W-1:0] dir_z;
    depth_t focal_sample;
  } meta_t;

  typedef struct packed {
    station_t station;
    logic signed [CONE_INDEX_W-1:0] low;
    logic signed [CONE_INDEX_W-1:0] high;
    depth_t depth;
  } previous_t;

  typedef struct packed {
    depth_t first_depth;
    depth_t last_depth;
    logic   last_line;
  } interval_tag_t;

  typedef enum logic [2:0] {
    I_IDLE,
    I_READ,
    I_CAPTURE,
    I_REQUEST,
    I_DONE
  } issue_e;

  typedef enum logic [1:0] {
    S_IDLE,
    S_CAPTURE,
    S_REQUEST
  } station_e;

  typedef enum logic [1:0] {
    T_IDLE,
    T_SETS,
    T_WAIT,
    T_ENDS
  } interval_e;

  // line speeds
  logic [SPEED_W-1:0] line_speed2[MAX_LINES];
  logic [SPEED_ROOT_W-1:0] line_speed_root[MAX_LINES];
  logic unused_setup;

  assign unused_setup = ^{setup.first_bound, setup.focal_jump};

  always_ff @(posedge clk) begin
    if (setup_valid) begin
      line_speed2[setup.line] <= setup.speed2;
      line_speed_root[setup.line] <= setup.speed_root;
    end
  end

  // checkpoint and line issue to the directivity range
  issue_e issue_state;
  line_t issue_line;
  logic issue_first;
  line_const_t issue_const;
  depth_t issue_depth;
  logic issue_last;
  logic station_read;
  logic cone_req;
  logic cone_ready;
  logic [ORDER_PTR_W:0] order_count;
  logic order_room;
  logic cone_take;
  logic base_start;
  logic draining;

  assign order_room = order_count < (ORDER_PTR_W + 1)'(ORDERS);
  assign cone_req = (issue_state == I_REQUEST) && order_room && !stop;
  assign cone_take = cone_req && cone_ready;
  assign advance = cone_take && issue_line == last_line;
  assign base_start = stations_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_state <= I_IDLE;
      issue_line <= '0;
      issue_first <= 1'b0;
    end else begin
      case (issue_state)
        I_IDLE: begin
          if (start) begin
            issue_state <= I_READ;
            issue_line  <= '0;
            issue_first <= 1'b1;
          end
        end
        I_READ: begin
          if (stop) begin
            issue_state <= I_DONE;
          end else if (point_valid && !station_read && !line_hold) begin
            issue_state <= I_CAPTURE;
          end
        end
        I_CAPTURE: issue_state <= I_REQUEST;
        I_REQUEST: begin
          if (stop) begin
            issue_state <= I_DONE;
          end else if (cone_take) begin
            issue_state <= (issue_line == last_line && issue_last) ? I_DONE : I_READ;
            issue_line  <= (issue_line == last_line) ? '0 : issue_line + 1'b1;
            if (issue_line == last_line) issue_first <= 1'b0;
          end
        end
        default: begin
          if (!draining) issue_state <= I_IDLE;
        end
      endcase
    end
    if (issue_state == I_CAPTURE) begin
      issue_const <= line_rdata;
      issue_depth <= point;
      issue_last  <= point_last;
    end
  end

  // directivity range
  logic dir_valid;
  line_t dir_tag;
  logic signed [CONE_INDEX_W-1:0] dir_low;
  logic signed [CONE_INDEX_W-1:0] dir_high;

  hbf_ctl_span_cone u_cone (
      .clk          (clk),
      .rst_n        (rst_n),
      .kind         (kind),
      .probe        (probe),
      .lane_elements(lane_elements),
      .scale        (scale),
      .dir_cos      (dir_cos),
      .center_z     (center_z),
      .req_valid    (cone_req),
      .req_ready    (cone_ready),
      .req_line     (issue_const),
      .req_depth    (issue_depth),
      .req_tag      (issue_line),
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

  // requests and ranges in request order
  order_t order_in;
  logic [$bits(order_t)-1:0] order_bits;
  order_t order_head;
  range_t range_in;
  logic [$bits(range_t)-1:0] range_bits;
  range_t range_head;
  logic [ORDER_PTR_W:0] range_count;
  logic range_pop;

  assign order_in.depth = issue_depth;
  assign order_in.first = issue_first;
  assign order_in.last  = issue_last;
  assign range_in.line  = dir_tag;
  assign range_in.low   = dir_low;
  assign range_in.high  = dir_high;

  hbf_fifo #(
      .DEPTH(ORDERS),
      .WIDTH($bits(order_t))
  ) u_orders (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cone_take),
      .push_data(order_in),
      .pop      (range_pop),
      .count    (order_count),
      .head     (order_bits)
  );

  hbf_fifo #(
      .DEPTH(ORDERS),
      .WIDTH($bits(range_t))
  ) u_ranges (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (dir_valid),
      .push_data(range_in),
      .pop      (range_pop),
      .count    (range_count),
      .head     (range_bits)
  );

  assign order_head = order_t'(order_bits);
  assign range_head = range_t'(range_bits);

  // stations, started as the ranges arrive
  station_e station_state;
  meta_t station_meta;
  line_const_t station_const;
  logic station_req;
  logic station_ready;
  logic station_take;
  logic [STATION_PTR_W:0] meta_count;
  logic meta_room;
  logic station_valid;
  station_t station;
  logic pair_pop;
  logic stations_open;

  assign meta_room = meta_count < (STATION_PTR_W + 1)'(STATIONS);
  assign station_read = stations_open && (station_state == S_IDLE) && range_count != '0 &&
      meta_room && !line_hold && !stop;
  assign range_pop = station_read || (stop && range_count != '0);
  assign station_req = station_state == S_REQUEST;
  assign station_take = station_req && station_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      station_state <= S_IDLE;
      stations_open <= 1'b0;
    end else begin
      if (start) begin
        stations_open <= 1'b0;
      end else if (stations_start) begin
        stations_open <= 1'b1;
      end
      case (station_state)
        S_IDLE: if (station_read) station_state <= S_CAPTURE;
        S_CAPTURE: station_state <= S_REQUEST;
        default: if (station_take) station_state <= S_IDLE;
      endcase
    end
    if (station_read) begin
      station_meta.order <= order_head;
      station_meta.range <= range_head;
    end
    if (station_state == S_CAPTURE) begin
      station_const <= line_rdata;
      station_meta.dir_x <= line_rdata.dir_x;
      station_meta.dir_z <= line_rdata.dir_z;
      station_meta.focal_sample <= line_rdata.focal_sample;
    end
  end

  assign line_re = station_read || (issue_state == I_READ && point_valid && !stop && !line_hold);
  assign line_raddr = LINE_ADDR_W'(station_read ? range_head.line : issue_line);

  hbf_ctl_span_station u_station (
      .clk          (clk),
      .rst_n        (rst_n),
      .tx_mode      (tx_mode),
      .elements     (elements),
      .half_step    (half_step),
      .tx_sine      (tx_sine),
      .tx_cosine    (tx_cosine),
      .source_x     (source_x),
      .source_z     (source_z),
      .origin_x     (origin_x),
      .center_z     (center_z),
      .base_start   (base_start),
      .req_valid    (station_req),
      .req_ready    (station_ready),
      .req_line     (station_const),
      .req_depth    (station_meta.order.depth),
      .req_tag      (station_meta.range.line),
      .root_valid   (root_valid),
      .root_operand (root_operand),
      .root_tag     (root_tag),
      .result_valid (result_valid),
      .result_root  (result_root),
      .result_tag   (result_tag),
      .station_valid(station_valid),
      .station      (station)
  );

  // stations and what their intervals need, in request order
  logic [$bits(meta_t)-1:0] meta_bits;
  meta_t meta_head;
  logic [$bits(station_t)-1:0] station_bits;
  station_t station_head;
  logic [STATION_PTR_W:0] station_count;

  hbf_fifo #(
      .DEPTH(STATIONS),
      .WIDTH($bits(meta_t))
  ) u_metas (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (station_take),
      .push_data(station_meta),
      .pop      (pair_pop),
      .count    (meta_count),
      .head     (meta_bits)
  );

  hbf_fifo #(
      .DEPTH(STATIONS),
      .WIDTH($bits(station_t))
  ) u_stations (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (station_valid),
      .push_data(station),
      .pop      (pair_pop),
      .count    (station_count),
      .head     (station_bits)
  );

  assign meta_head = meta_t'(meta_bits);
  assign station_head = station_t'(station_bits);

  // Previous checkpoint of every line. The read returns the old word of the
  // address written in the same cycle.
  previous_t previous_in;
  previous_t previous;
  logic [$bits(previous_t)-1:0] previous_bits;

  assign previous_in.station = station_head;
  assign previous_in.low = meta_head.range.low;
  assign previous_in.high = meta_head.range.high;
  assign previous_in.depth = meta_head.order.depth;

  hbf_ram_1r1w #(
      .WORDS(MAX_LINES),
      .WIDTH($bits(previous_t))
  ) u_previous (
      .clk  (clk),
      .re   (pair_pop),
      .raddr(LINE_ADDR_W'(meta_head.range.line)),
      .rdata(previous_bits),
      .we   (pair_pop),
      .waddr(LINE_ADDR_W'(meta_head.range.line)),
      .wdata(previous_in)
  );

  assign previous = previous_t'(previous_bits);

  // one interval of one line through the sets and the ends
  interval_e interval_state;
  meta_t current_meta;
  previous_t current;
  logic set_req;
  station_t first_station;
  logic set_valid;
  interval_set_t set;
  interval_set_t held_set;
  logic ends_req;
  logic ends_ready;
  logic ends_take;
  logic signed [CONE_INDEX_W-1:0] set_low[2];
  logic signed [CONE_INDEX_W-1:0] set_high[2];
  depth_t set_span;
  depth_t set_first_depth;
  logic [END_PTR_W:0] tag_count;
  logic tag_room;

  assign tag_room = tag_count < (END_PTR_W + 1)'(ENDS - 1);
  assign pair_pop = (interval_state == T_IDLE) && station_count != '0 && meta_count != '0 &&
      tag_room;
  assign set_req = interval_state == T_SETS;
  assign ends_req = interval_state == T_ENDS;
  assign ends_take = ends_req && ends_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      interval_state <= T_IDLE;
    end else begin
      case (interval_state)
        T_IDLE: begin
          if (pair_pop && !stop && (!meta_head.order.first || meta_head.order.last)) begin
            interval_state <= T_SETS;
          end
        end
        T_SETS: interval_state <= T_WAIT;
        T_WAIT: if (set_valid) interval_state <= T_ENDS;
        default: if (ends_take) interval_state <= T_IDLE;
      endcase
    end
    if (pair_pop) begin
      current_meta <= meta_head;
      current <= previous_in;
    end
    if (set_valid) begin
      held_set <= set;
    end
    if (set_req) begin
      first_station <= current_meta.order.first ? current.station : previous.station;
      set_first_depth <= current_meta.order.first ? current.depth : previous.depth;
    end
  end

  always_comb begin
    if (current_meta.order.first) begin
      set_low[0]  = current.low;
      set_high[0] = current.high;
      set_span    = '0;
    end else begin
      set_low[0]  = previous.low;
      set_high[0] = previous.high;
      set_span    = current.depth - previous.depth;
    end
    set_low[1]  = current.low;
    set_high[1] = current.high;
  end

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
      .req_first       (current_meta.order.first ? current.station : previous.station),
      .req_last        (current.station),
      .req_cone_low    (set_low),
      .req_cone_high   (set_high),
      .req_span        (set_span),
      .req_before_focal(current.depth < current_meta.focal_sample),
      .req_dir_x       (current_meta.dir_x),
      .req_dir_z       (current_meta.dir_z),
      .req_speed2      (line_speed2[current_meta.range.line]),
      .req_speed_root  (line_speed_root[current_meta.range.line]),
      .set_valid       (set_valid),
      .set             (set)
  );

  // delay bounds at both ends, on their own square root
  logic ends_root_valid;
  logic [ROOT_IN_W-1:0] ends_root_operand;
  root_tag_t ends_root_tag;
  logic ends_result_valid;
  logic [ROOT_W-1:0] ends_result_root;
  logic [$bits(root_tag_t)-1:0] ends_result_bits;
  logic ends_valid;
  line_end_t ends_line;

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
      .req_first    (first_station),
      .req_last     (current.station),
      .req_set      (held_set),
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
      .end_valid    (ends_valid),
      .line_end     (ends_line)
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

  // interval depths beside the ends, and the close after the last line
  interval_tag_t tag_in;
  logic [$bits(interval_tag_t)-1:0] tag_bits;
  interval_tag_t tag_head;
  logic tag_pop;
  logic closing;

  assign tag_in.first_depth = set_first_depth;
  assign tag_in.last_depth = current.depth;
  assign tag_in.last_line = current_meta.range.line == last_line;

  hbf_fifo #(
      .DEPTH(ENDS),
      .WIDTH($bits(interval_tag_t))
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ends_take),
      .push_data(tag_in),
      .pop      (tag_pop),
      .count    (tag_count),
      .head     (tag_bits)
  );

  assign tag_head = interval_tag_t'(tag_bits);
  assign tag_pop = (ends_valid && !tag_head.last_line) || closing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closing <= 1'b0;
    end else begin
      closing <= ends_valid && tag_head.last_line;
    end
  end

  // a stopped walk drains without reaching the bound
  assign end_valid = ends_valid && !stop;
  assign line_end = ends_line;
  assign first_depth = tag_head.first_depth;
  assign last_depth = tag_head.last_depth;
  assign close = closing && !stop;

  assign draining = order_count != '0 || range_count != '0 || station_state != S_IDLE ||
      meta_count != '0 || station_count != '0 || interval_state != T_IDLE || tag_count != '0 ||
      closing;
  assign busy = issue_state != I_IDLE;

endmodule
