package hbf_geom_pkg;

  import hbf_pkg::*;

  // tracker arithmetic
  localparam int unsigned DIST_W = 22;
  localparam int unsigned DIST2_W = 48;
  localparam int unsigned DIFF_W = 32;
  localparam int unsigned PROJ_W = 24;
  localparam int unsigned SEED_BLOCK = 256;
  localparam int unsigned BLOCK_W = DEPTH_W - $clog2(SEED_BLOCK) + 1;

  // receive tracker seed of one lane state
  typedef struct packed {
    logic [DIST2_W-1:0] dist2;
    logic signed [DIFF_W-1:0] diff1;
    logic [DIST_W-1:0] distance;
    logic signed [PROJ_W-1:0] proj;
    logic signed [PROJ_W-1:0] proj_step;
  } rx_seed_t;

  // transmit tracker seed of one slot
  typedef struct packed {
    logic [DIST2_W-1:0] dist2;
    logic signed [DIFF_W-1:0] diff1;
    logic [DIST_W-1:0] distance;
    logic signed [DIST_W+1:0] base;
    logic negate;
  } tx_seed_t;

  // what the engine needs of a line besides its seeds
  typedef struct packed {
    logic signed [DIFF_W-1:0] diff2;
    logic signed [DELAY_W-1:0] first_bound;
    depth_t focal_sample;
    logic [DELAY_W-1:0] focal_jump;
    logic [7:0] entry_step;
    logic signed [23:0] ap_center0;
    logic signed [23:0] ap_center_step;
    logic [23:0] ap_half_step;
  } line_setup_t;

endpackage
