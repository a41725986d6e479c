package hbf_geom_pkg;

  import hbf_pkg::*;

  // fraction bits of u: coordinates, distances and the transmit terms
  localparam int unsigned COORD_FRAC = 10;
  localparam int unsigned DIST_FRAC = 5;
  localparam int unsigned TX_FRAC = 22;
  localparam int unsigned PROJ_FRAC = 14;

  // a squared coordinate over a squared distance
  localparam int unsigned SQUARE_SHIFT = 2 * (COORD_FRAC - DIST_FRAC);

  // tracker arithmetic
  localparam int unsigned DIST_W = 25;
  localparam int unsigned DIST2_W = 58;
  localparam int unsigned RESID_W = 37;
  localparam int unsigned DIFF_W = 46;
  localparam int unsigned DIFF2_W = 32;
  localparam int unsigned PROJ_W = 36;
  localparam int unsigned PSTEP_W = 24;
  localparam int unsigned TX_W = 44;
  localparam int unsigned SEARCH_STEPS = 10;
  localparam int unsigned SEED_BLOCK = 256;
  localparam int unsigned BLOCK_NUM_W = DEPTH_W - $clog2(SEED_BLOCK);
  localparam int unsigned BLOCK_W = BLOCK_NUM_W + 1;
  localparam logic [BLOCK_NUM_W-1:0] BLOCK_NONE = '1;

  // applied delay in 1/128 sample
  localparam int unsigned APPLIED_W = DELAY_W + FRAC_W;
  localparam int unsigned ROUND_SHIFT = TX_FRAC - SUBPHASE_W;

  // geometry formats
  localparam int unsigned COORD_W = 32;
  localparam int unsigned DIR_W = 26;
  localparam int unsigned NORMAL_W = 16;

  // probe table of four fields a probe, element count and element table
  localparam int unsigned PROBE_FIELDS = 4;
  localparam int unsigned PROBE_INDEX_W = $clog2(PROBES * PROBE_FIELDS);
  localparam int unsigned ELEMENT_COUNT_W = 8;
  localparam int unsigned ELEMENT_ADDR_W = $clog2(PROBES * MAX_ELEMENTS);

  // aperture half-width step and window growth of a line setup
  localparam int unsigned HALF_STEP_W = 24;
  localparam int unsigned ENTRY_STEP_W = 8;

  // fixed-point shifts of the delay computation
  localparam int unsigned POS_FRAC_W = 8;
  localparam int unsigned STEER_FRAC_W = 14;
  localparam int unsigned CENTER_FRAC_W = 16;
  localparam int unsigned APERTURE_STEP_FRAC_W = 24;
  localparam int unsigned ANGLE_SHIFT = 15;
  localparam int unsigned SCALE_SHIFT = 24;
  localparam int unsigned STEP_SHIFT = 11;
  localparam int unsigned ALONG_SHIFT = 11;
  localparam int unsigned PROJ_SHIFT = 11;
  localparam int unsigned PLANE_SHIFT = 12;
  localparam int unsigned TX_STEP_SHIFT = 23;
  localparam int unsigned PSTEP_SHIFT = 22;
  localparam int unsigned S2_SHIFT = 22;
  localparam int unsigned FOCAL_SHIFT = 11;
  localparam int unsigned VECTOR_SHIFT = 16;
  localparam int unsigned SAMPLE_SHIFT = 14;

  // unit conversions of the event parameters
  localparam int unsigned SCALE_DIVISOR = 125;
  localparam int unsigned HALF_STEP_FACTOR = 64000;
  localparam int unsigned CENTER_STEP_FACTOR = 4000;

  // entry_step allows two rows of rounding beyond one pitch, and the first
  // bound takes the elements within 1.5 elements of the aperture centre
  localparam int ENTRY_MARGIN = 2;
  localparam int FIRST_BOUND_REACH = 3 << (CENTER_FRAC_W - 1);

  // command to lane delay
  localparam int unsigned DLY_LAT = 13;

  // receive tracker seed of one lane state
  typedef struct packed {
    logic signed [RESID_W-1:0] resid;
    logic signed [DIFF_W-1:0] diff1;
    logic [DIST_W-1:0] distance;
    logic signed [PROJ_W-1:0] proj;
    logic signed [PSTEP_W-1:0] proj_step;
  } rx_seed_t;

  // transmit tracker seed of one slot; a plane wave keeps its distance in
  // base and its step in diff1
  typedef struct packed {
    logic plane;
    logic signed [RESID_W-1:0] resid;
    logic signed [DIFF_W-1:0] diff1;
    logic [DIST_W-1:0] distance;
    logic signed [TX_W-1:0] base;
  } tx_seed_t;

  // what the engine needs of a line besides its seeds
  typedef struct packed {
    logic signed [DIFF2_W-1:0] diff2;
    logic signed [DELAY_W-1:0] first_bound;
    depth_t focal_sample;
    logic [DELAY_W-1:0] focal_jump;
    logic [ENTRY_STEP_W-1:0] entry_step;
    logic signed [23:0] ap_center0;
    logic signed [23:0] ap_center_step;
    logic [HALF_STEP_W-1:0] ap_half_step;
  } line_setup_t;

  // work items of the seed pipeline in hbf_geom
  typedef enum logic [2:0] {
    ITEM_RX = 3'd0,
    ITEM_TX = 3'd1,
    ITEM_PLANE = 3'd2,
    ITEM_FOCAL = 3'd3,
    ITEM_BASE = 3'd4
  } item_kind_e;

  localparam int unsigned SCALE_W = 32;
  localparam int unsigned S2_W = 28;
  localparam int unsigned ROOT_IN_W = 60;

  typedef struct packed {
    logic [ENGINE_W-1:0] engine;
    logic buffer;
    logic [SLOT_W-1:0] slot;
    logic [GROUP_W-1:0] group;
    logic [3:0] lane;
    logic [BLOCK_NUM_W-1:0] block;
    logic in_aperture;
  } seed_tag_t;

  typedef struct packed {
    item_kind_e kind;
    seed_tag_t tag;
    depth_t depth;
    logic signed [COORD_W-1:0] origin_x;
    logic signed [COORD_W-1:0] origin_z;
    logic signed [DIR_W-1:0] dir_x;
    logic signed [DIR_W-1:0] dir_z;
    logic [S2_W-1:0] s2;
    pos_t point_x;
    pos_t point_z;
    logic signed [DIR_W-1:0] normal_x;
    logic signed [DIR_W-1:0] normal_z;
    logic [SCALE_W-1:0] scale;
  } seed_item_t;

  typedef struct packed {
    item_kind_e kind;
    seed_tag_t tag;
    logic [ROOT_IN_W/2-1:0] distance;
    logic signed [RESID_W-1:0] resid;
    logic signed [DIFF_W-1:0] diff1;
    logic signed [PROJ_W-1:0] proj;
    logic signed [PSTEP_W-1:0] proj_step;
    logic signed [TX_W-1:0] plane_distance;
  } seed_result_t;

  // event parameters used by the line constants
  typedef struct packed {
    logic [1:0] probe;
    tx_mode_e tx_mode;
    logic [5:0] lines;
    logic [DEPTH_W-1:0] samples;
    logic [15:0] fs_khz;
    logic [11:0] sound_mps;
    logic signed [15:0] line_pos0;
    logic signed [15:0] line_pos_step;
    angle_t steer0;
    angle_t steer_step;
    pos_t tx_origin_x;
    pos_t tx_source_x;
    pos_t tx_source_z;
    angle_t tx_angle;
    logic [7:0] fnum;
  } line_cfg_t;

  // per-line constants kept by hbf_geom for re-seeds
  typedef struct packed {
    logic signed [COORD_W-1:0] origin_x;
    logic signed [COORD_W-1:0] origin_z;
    logic signed [DIR_W-1:0] dir_x;
    logic signed [DIR_W-1:0] dir_z;
    logic [S2_W-1:0] s2;
    depth_t focal_sample;
    logic signed [23:0] ap_center0;
    logic signed [23:0] ap_center_step;
  } line_const_t;

  // seed job handed from the issue side to the collector
  typedef struct packed {
    logic buffer;
    logic [LINE_W-1:0] line;
    logic [BLOCK_NUM_W-1:0] block;
    logic focal;
    logic [DIFF2_W-1:0] diff2;
    depth_t focal_sample;
    logic signed [23:0] ap_center0;
    logic signed [23:0] ap_center_step;
  } job_t;

  // line parameters of an event entry
  function automatic line_cfg_t event_line_cfg(input event_cfg_t cfg);
    line_cfg_t line_cfg;
    line_cfg.probe = cfg.probe;
    line_cfg.tx_mode = cfg.tx_mode;
    line_cfg.lines = cfg.lines;
    line_cfg.samples = cfg.samples;
    line_cfg.fs_khz = cfg.fs_khz;
    line_cfg.sound_mps = cfg.sound_mps;
    line_cfg.line_pos0 = cfg.line_pos0;
    line_cfg.line_pos_step = cfg.line_pos_step;
    line_cfg.steer0 = cfg.steer0;
    line_cfg.steer_step = cfg.steer_step;
    line_cfg.tx_origin_x = cfg.tx_origin_x;
    line_cfg.tx_source_x = cfg.tx_source_x;
    line_cfg.tx_source_z = cfg.tx_source_z;
    line_cfg.tx_angle = cfg.tx_angle;
    line_cfg.fnum = cfg.fnum;
    return line_cfg;
  endfunction

endpackage
