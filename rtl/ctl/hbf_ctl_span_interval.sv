module hbf_ctl_span_interval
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
    input logic [ELEMENT_COUNT_W-1:0] lane_elements,
    input logic [SCALE_W-1:0] scale,
    input logic signed [COORD_W-1:0] source_x,
    input logic signed [COORD_W-1:0] source_z,
    input logic signed [COORD_W-1:0] center_z,
    input logic signed [COORD_W-1:0] surface_z,

    // speed of every line, from the line setup
    input logic setup_valid,
    input line_bounds_t setup,

    input  logic stop,
    output logic busy,

    // one station with its request and range, in request order
    input  logic       pair_valid,
    input  span_meta_t pair_meta,
    input  station_t   pair_station,
    output logic       pair_pop,

    output logic element_re,
    output logic [ELEMENT_ADDR_W-1:0] element_raddr,
    input pos_t element_x,
    input pos_t element_z,

    // the lines of every interval in order, then its close
    output logic end_valid,
    output line_end_t line_end,
    output depth_t first_depth,
    output depth_t last_depth,
    output logic close
);

  localparam int unsigned ENDS = 8;
  localparam int unsigned END_PTR_W = $clog2(ENDS);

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

  // Previous checkpoint of every line. The read returns the old word of the
  // address written in the same cycle.
  previous_t previous_in;
  previous_t previous;
  logic [$bits(previous_t)-1:0] previous_bits;

  assign previous_in.station = pair_station;
  assign previous_in.low = pair_meta.range.low;
  assign previous_in.high = pair_meta.range.high;
  assign previous_in.depth = pair_meta.order.depth;

  hbf_ram_1r1w #(
      .WORDS(MAX_LINES),
      .WIDTH($bits(previous_t))
  ) u_previous (
      .clk  (clk),
      .re   (pair_pop),
      .raddr(LINE_ADDR_W'(pair_meta.range.line)),
      .rdata(previous_bits),
      .we   (pair_pop),
      .waddr(LINE_ADDR_W'(pair_meta.range.line)),
      .wdata(previous_in)
  );

  assign previous = previous_t'(previous_bits);

  // one interval of one line through the sets and the ends
  interval_e interval_state;
  span_meta_t current_meta;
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

  assign tag_room  = tag_count < (END_PTR_W + 1)'(ENDS - 1);
  assign pair_pop  = (interval_state == T_IDLE) && pair_valid && tag_room;
  assign set_req   = interval_state == T_SETS;
  assign ends_req  = interval_state == T_ENDS;
  assign ends_take = ends_req && ends_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      interval_state <= T_IDLE;
    end else begin
      case (interval_state)
        T_IDLE: begin
          if (pair_pop && !stop && (!pair_meta.order.first || pair_meta.order.last)) begin
            interval_state <= T_SETS;
          end
        end
        T_SETS:  interval_state <= T_WAIT;
        T_WAIT:  if (set_valid) interval_state <= T_ENDS;
        default: if (ends_take) interval_state <= T_IDLE;
      endcase
    end
    if (pair_pop) begin
      current_meta <= pair_meta;
      current <= previous_in;
    end
    if (set_valid) begin
      held_set <= set;
    end
    if (set_req) begin
      first_station   <= current_meta.order.first ? current.station : previous.station;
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
  assign tag_in.last_depth  = current.depth;
  assign tag_in.last_line   = current_meta.range.line == last_line;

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
  assign tag_pop  = (ends_valid && !tag_head.last_line) || closing;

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

  assign busy = interval_state != T_IDLE || tag_count != '0 || closing;

endmodule
