package hbf_ctl_span_pkg;

  localparam int unsigned SPAN_AXIS_W = 36;

  typedef enum logic [2:0] {
    POINT_END_LOW,
    POINT_END_HIGH,
    POINT_NEAR,
    POINT_TRANSMIT,
    POINT_BASE
  } span_item_e;

  // one square root operand or direct value
  typedef struct packed {
    span_item_e kind;
    logic last;
    logic before_focal;
    logic empty;
    logic direct;
    logic signed [SPAN_AXIS_W-1:0] value;
  } span_tag_t;

  // sample point in 2^-10 u, unclamped aperture ends in elements
  localparam int unsigned POINT_W = hbf_geom_pkg::COORD_W + 2;
  localparam int unsigned END_W = 20;
  localparam int unsigned ROOT_W = hbf_geom_pkg::ROOT_IN_W / 2;
  localparam int unsigned DEPTH_SPAN_W = hbf_pkg::DEPTH_W + 1;

  // users of the shared square root
  typedef enum logic [2:0] {
    ROOT_BASE,
    ROOT_SOURCE,
    ROOT_RADIAL,
    ROOT_ELEMENT,
    ROOT_SETUP
  } root_kind_e;


  typedef struct packed {
    root_kind_e kind;
    logic [hbf_pkg::LINE_W-1:0] line;
  } root_tag_t;

  // one line at one checkpoint, without its directivity range
  typedef struct packed {
    logic [hbf_pkg::LINE_W-1:0] line;
    logic signed [POINT_W-1:0] point_x;
    logic signed [POINT_W-1:0] point_z;
    logic signed [SPAN_AXIS_W-1:0] transmit;
    logic [ROOT_W-1:0] source;
    logic signed [SPAN_AXIS_W-1:0] radial;
    logic signed [END_W-1:0] aperture_low;
    logic signed [END_W-1:0] aperture_high;
  } station_t;

  // speed of the sample point, v2 = (n2 >> 22) + 1 and isqrt(v2), and the
  // sags of an interval in 2^-10 u
  localparam int unsigned SPEED_W = 30;
  localparam int unsigned SPEED_ROOT_W = SPEED_W / 2;
  localparam int unsigned SAG_W = DEPTH_SPAN_W + SPEED_ROOT_W + 2;

  // the sets of one line over one interval and its sags
  typedef struct packed {
    logic signed [END_W-1:0] counted_low;
    logic signed [END_W-1:0] counted_high;
    logic signed [END_W-1:0] weighted_low;
    logic signed [END_W-1:0] weighted_high;
    logic counted;
    logic weighted;
    logic [1:0] on_array;
    logic [SAG_W-1:0] sag_high;
    logic [SAG_W-1:0] sag_low;
  } interval_set_t;

  // what the bounds need of a line's setup
  typedef struct packed {
    logic [hbf_pkg::LINE_W-1:0] line;
    logic signed [hbf_pkg::DELAY_W-1:0] first_bound;
    logic [hbf_pkg::DELAY_W-1:0] focal_jump;
    logic [SPEED_W-1:0] speed2;
    logic [SPEED_ROOT_W-1:0] speed_root;
  } line_bounds_t;

  // delay bounds of one line at both ends of an interval, in 2^-10 u
  // before the delay offset
  localparam int unsigned VALUE_W = SPAN_AXIS_W + 4;

  typedef logic signed [VALUE_W-1:0] value_t;

  typedef struct packed {
    logic [hbf_pkg::LINE_W-1:0] line;
    logic counted;
    logic weighted;
    logic [1:0] on_array;
    value_t [1:0] counted_high;
    value_t [1:0] weighted_high;
    value_t [1:0] weighted_low;
  } line_end_t;

  // engine schedule of the lag rule, scaled by the rate limit
  localparam int unsigned SPAN_SCHEDULE_W = 64;

  // largest span of an entry, as read in CHECK_SPAN
  localparam int unsigned CHECK_SPAN_W = 16;

  // a checkpoint request and its directivity range, in request order
  typedef struct packed {
    hbf_pkg::depth_t depth;
    logic first;
    logic last;
  } span_order_t;

  typedef struct packed {
    hbf_pkg::line_t line;
    logic signed [hbf_ctl_span_cone_pkg::CONE_INDEX_W-1:0] low;
    logic signed [hbf_ctl_span_cone_pkg::CONE_INDEX_W-1:0] high;
  } span_range_t;

  // what the interval of a station needs besides the station
  typedef struct packed {
    span_order_t order;
    span_range_t range;
    logic signed [hbf_geom_pkg::DIR_W-1:0] dir_x;
    logic signed [hbf_geom_pkg::DIR_W-1:0] dir_z;
    hbf_pkg::depth_t focal_sample;
  } span_meta_t;

endpackage
