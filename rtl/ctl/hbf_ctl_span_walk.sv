module hbf_ctl_span_walk
  import hbf_pkg::*;
  import hbf_geom_pkg::*;
  import hbf_ctl_span_pkg::*;
  import hbf_ctl_span_cone_pkg::*;
#(
    localparam int unsigned LINE_ADDR_W = (MAX_LINES > 1) ? $clog2(MAX_LINES) : 1
) (
    input logic clk,
    input logic rst_n,

    // event constants, held for the walk of an entry
    input probe_kind_e kind,
    input logic [PROBE_W-1:0] probe,
    input tx_mode_e tx_mode,
    input line_t last_line,
    input logic [ELEMENT_COUNT_W-1:0] elements,
    input logic [ELEMENT_COUNT_W-1:0] lane_elements,
    input logic [SCALE_W-1:0] scale,
    input logic [DIR_COS_W-1:0] dir_cos,
    input logic [HALF_STEP_W-1:0] half_step,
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
  localparam int unsigned ORDER_PTR_W = $clog2(ORDERS);
  localparam int unsigned STATION_PTR_W = $clog2(STATIONS);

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
      issue_line  <= '0;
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
  span_order_t order_in;
  logic [$bits(span_order_t)-1:0] order_bits;
  span_order_t order_head;
  span_range_t range_in;
  logic [$bits(span_range_t)-1:0] range_bits;
  span_range_t range_head;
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
      .WIDTH($bits(span_order_t))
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
      .WIDTH($bits(span_range_t))
  ) u_ranges (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (dir_valid),
      .push_data(range_in),
      .pop      (range_pop),
      .count    (range_count),
      .head     (range_bits)
  );

  assign order_head = span_order_t'(order_bits);
  assign range_head = span_range_t'(range_bits);

  // stations, started as the ranges arrive
  station_e station_state;
  span_meta_t station_meta;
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
  logic [$bits(span_meta_t)-1:0] meta_bits;
  span_meta_t meta_head;
  logic [$bits(station_t)-1:0] station_bits;
  station_t station_head;
  logic [STATION_PTR_W:0] station_count;

  hbf_fifo #(
      .DEPTH(STATIONS),
      .WIDTH($bits(span_meta_t))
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

  assign meta_head = span_meta_t'(meta_bits);
  assign station_head = station_t'(station_bits);

  // previous checkpoint of every line, the sets and the ends
  logic interval_busy;

  hbf_ctl_span_interval u_interval (
      .clk          (clk),
      .rst_n        (rst_n),
      .kind         (kind),
      .probe        (probe),
      .tx_mode      (tx_mode),
      .last_line    (last_line),
      .lane_elements(lane_elements),
      .scale        (scale),
      .source_x     (source_x),
      .source_z     (source_z),
      .center_z     (center_z),
      .surface_z    (surface_z),
      .setup_valid  (setup_valid),
      .setup        (setup),
      .stop         (stop),
      .busy         (interval_busy),
      .pair_valid   (station_count != '0 && meta_count != '0),
      .pair_meta    (meta_head),
      .pair_station (station_head),
      .pair_pop     (pair_pop),
      .element_re   (element_re),
      .element_raddr(element_raddr),
      .element_x    (element_x),
      .element_z    (element_z),
      .end_valid    (end_valid),
      .line_end     (line_end),
      .first_depth  (first_depth),
      .last_depth   (last_depth),
      .close        (close)
  );

  assign draining = order_count != '0 || range_count != '0 || station_state != S_IDLE ||
      meta_count != '0 || station_count != '0 || interval_busy;
  assign busy = issue_state != I_IDLE;

endmodule
