package hbf_ctl_span_cone_pkg;

  import hbf_pkg::*;
  import hbf_geom_pkg::*;

  // element reads of the directivity bisections, two per cycle
  localparam int unsigned CONE_READS = 2;

  // an element index of a directivity range, -1 to 128
  localparam int unsigned CONE_INDEX_W = 9;

  localparam int unsigned CONE_ELEMENT_W = $clog2(MAX_ELEMENTS);
  localparam int unsigned CONE_BOUND_W = CONE_ELEMENT_W + 1;
  localparam int unsigned CONE_OFFSET_W = $clog2(SEED_BLOCK);
  localparam int unsigned CONE_CURVE_W = 2 * CONE_OFFSET_W + S2_W;

  // evaluation stages after the registered table words
  localparam int unsigned CONE_SCALED_LAT = 3;
  localparam int unsigned CONE_ROOT_STAGE = 12;
  localparam int unsigned CONE_LESS_STAGE = CONE_ROOT_STAGE + 1;
  localparam int unsigned CONE_EVAL_LAT = CONE_ROOT_STAGE + ROOT_IN_W / 2 + 4;

  // loop of one pass: issue, address, table read, table words, evaluation
  localparam int unsigned CONE_READ_LAT = 3;
  localparam int unsigned CONE_LOOP = CONE_READ_LAT + CONE_EVAL_LAT + 1;
  localparam int unsigned CONE_SLOT_W = $clog2(CONE_LOOP);

  // passes of one request: the array ends, the least distance, the pivot and
  // the element below it, then both range ends side by side
  localparam int unsigned CONE_STEPS = CONE_ELEMENT_W;
  localparam int unsigned CONE_PASS_ENDS = 0;
  localparam int unsigned CONE_PASS_LEAST = 1;
  localparam int unsigned CONE_PASS_PIVOT = CONE_PASS_LEAST + CONE_STEPS;
  localparam int unsigned CONE_PASS_BELOW = CONE_PASS_PIVOT + 1;
  localparam int unsigned CONE_PASS_RANGE = CONE_PASS_BELOW + 1;
  localparam int unsigned CONE_PASSES = CONE_PASS_RANGE + CONE_STEPS;
  localparam int unsigned CONE_PASS_W = $clog2(CONE_PASSES);

  // what the evaluations of a request need, kept per loop slot
  typedef struct packed {
    logic signed [COORD_W-1:0] block_x;
    logic signed [COORD_W-1:0] block_z;
    logic signed [COORD_W-1:0] point_x;
    logic signed [COORD_W-1:0] point_z;
    logic signed [DIR_W-1:0]   dir_x;
    logic signed [DIR_W-1:0]   dir_z;
    logic [CONE_OFFSET_W-1:0]  offset;
    logic [CONE_CURVE_W-1:0]   curve;
  } cone_context_t;

  // bisection state, with the least-distance search in the upper range
  typedef struct packed {
    logic [CONE_ELEMENT_W-1:0] least;
    logic [CONE_ELEMENT_W-1:0] pivot;
    logic found;
    logic after;
    logic first_ok;
    logic last_ok;
    logic [CONE_BOUND_W-1:0] upper_low;
    logic [CONE_BOUND_W-1:0] upper_high;
    logic [CONE_BOUND_W-1:0] lower_low;
    logic [CONE_BOUND_W-1:0] lower_high;
  } cone_state_t;

  typedef struct packed {
    logic fresh;
    logic [CONE_PASS_W-1:0] pass;
    logic [CONE_SLOT_W-1:0] slot;
    line_t tag;
    cone_state_t state;
    logic [CONE_READS-1:0][CONE_ELEMENT_W-1:0] element;
  } cone_token_t;

endpackage
