`include "hbf_defines.svh"

package hbf_pkg;

  // array sizes
  localparam int unsigned GROUPS = `HBF_GROUPS;
  localparam int unsigned ENGINES = `HBF_ENGINES;
  localparam int unsigned PORTS = GROUPS;
  localparam int unsigned LANES = 16;
  localparam int unsigned CHANNELS = GROUPS * LANES;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned MAX_LINES = ENGINES * SLOTS;
  localparam int unsigned MAX_ELEMENTS = 128;
  localparam int unsigned PROBES = 4;

  // ring store: a bank word holds two samples, so a block of 16 rows fills one
  // word of every bank
  localparam int unsigned BANKS = 8;
  localparam int unsigned WORD_SAMPLES = 2;
  localparam int unsigned BLOCK_ROWS = BANKS * WORD_SAMPLES;
  localparam int unsigned BANK_WORDS = `HBF_BANK_WORDS;
  localparam int unsigned BATCH_ROWS = BANKS;

  // 16 rows of the banks are never readable: a low-half write replaces the
  // high half of the previous pass early, and a read in the take cycle follows
  // that cycle's write
  localparam int unsigned RING_DEPTH = BLOCK_ROWS * (BANK_WORDS - 1);
  localparam int unsigned TAPS = 8;
  localparam int unsigned PHASES = 16;
  localparam int unsigned INTERP_ROWS = PHASES + 1;
  localparam int unsigned INTERP_SETS = 2;
  localparam int unsigned INTERP_SET_W = $clog2(INTERP_SETS);
  localparam int unsigned INTERP_SET_STRIDE = 256;
  localparam int unsigned WINDOW_PRE = 3;

  // core schedule: a frame visits every group once, a super-frame is
  // eight frames and one ring write cycle
  // a frame stays 8 cycles long with fewer groups and is idle after its last
  // group, so the tracker revisit and the credit loop keep their full length
  localparam int unsigned FRAME_CYCLES = 8;
  localparam int unsigned FRAMES_PER_SUPER = 8;
  localparam int unsigned SUPER_CYCLES = FRAME_CYCLES * FRAMES_PER_SUPER + 1;

  // event contexts in flight, used in cyclic order
  localparam int unsigned CONTEXTS = 4;

  // fixed latencies of the lane schedule: tracker command to ring request,
  // and ring request to ring response
  localparam int unsigned RING_REQ_LAT = 20;
  localparam int unsigned RING_RSP_LAT = 4;

  // result credits per engine in hbf_sum; they must cover the loop from a
  // frame start through the lanes and the sum queue back to the engine, or an
  // engine with one line at 40 MS/s falls behind the ring
  localparam int unsigned CREDIT_LOOP = RING_REQ_LAT + RING_RSP_LAT + 2 * FRAME_CYCLES + 24;
  localparam int unsigned SUM_CREDITS = 2 ** $clog2((CREDIT_LOOP + FRAME_CYCLES - 1) / FRAME_CYCLES);

  // widths
  localparam int unsigned SAMPLE_W = 14;
  localparam int unsigned ROW_W = 24;
  localparam int unsigned REACH_W = 17;
  localparam int unsigned DEPTH_W = 15;
  localparam int unsigned PHASE_W = 4;
  localparam int unsigned SUBPHASE_W = 3;
  localparam int unsigned FRAC_W = PHASE_W + SUBPHASE_W;
  localparam int unsigned FRAC_STEPS = 2 ** FRAC_W;
  localparam int unsigned DELAY_W = 20;
  localparam int unsigned COEF_W = 16;
  localparam int unsigned INTERP_W = 16;
  localparam int unsigned WEIGHT_W = 16;
  localparam int unsigned PROD_W = 32;
  localparam int unsigned ACC_W = 40;
  localparam int unsigned RF_W = 24;
  localparam int unsigned MIX_W = 18;
  localparam int unsigned IQ_W = 16;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned POS_W = 24;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned PROBE_W = $clog2(PROBES);
  localparam int unsigned FS_KHZ_W = 16;
  localparam int unsigned DELAY_OFFSET_W = 16;
  localparam int unsigned DIR_COS_W = 16;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned IQ_TAPS = 64;
  localparam int unsigned IQ_SETS = 4;
  localparam int unsigned WINDOW_ENTRIES = 256;

  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned ENGINE_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned CHAN_W = $clog2(CHANNELS);
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned LINE_W = $clog2(MAX_LINES);
  localparam int unsigned CTX_W = $clog2(CONTEXTS);
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam int unsigned BLOCK_ROW_W = $clog2(BLOCK_ROWS);
  localparam int unsigned FRAME_W = $clog2(FRAME_CYCLES);
  localparam int unsigned CYCLE_W = $clog2(SUPER_CYCLES);

  // bus widths
  localparam int unsigned AXIL_ADDR_W = 16;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned BLOCK_BYTES = 64;
  localparam int unsigned BLOCK_WORDS = BLOCK_BYTES / (WORD_W / 8);

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [REACH_W-1:0] reach_t;

  // a reach that never ends the rows of an event
  localparam reach_t REACH_NONE = '1;
  typedef logic [DEPTH_W-1:0] depth_t;
  typedef logic [CTX_W-1:0] ctx_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic signed [POS_W-1:0] pos_t;
  typedef logic signed [ANGLE_W-1:0] angle_t;
  typedef logic signed [INTERP_W-1:0] interp_t;
  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [RF_W-1:0] rf_t;

  typedef enum logic [1:0] {
    PROBE_LINEAR = 2'd0,
    PROBE_CONVEX = 2'd1,
    PROBE_PHASED = 2'd2
  } probe_kind_e;

  typedef enum logic [1:0] {
    TX_FOCUSED = 2'd0,
    TX_PLANE = 2'd1,
    TX_DIVERGING = 2'd2
  } tx_mode_e;

  // outcome of one 8-sample ring window
  typedef enum logic [1:0] {
    RING_OK = 2'd0,
    RING_UNWRITTEN = 2'd1,
    RING_OVERWRITTEN = 2'd2,
    RING_DATA_END = 2'd3
  } ring_status_e;

  // line status flags, as written to the line header
  typedef struct packed {
    logic read_error;
    logic unwritten;
    logic overrun;
    logic ended_early;
    logic invalid;
  } line_flags_t;

  // one entry of the event sequence table
  typedef struct packed {
    logic [PROBE_W-1:0] probe;
    tx_mode_e tx_mode;
    logic [5:0] lines;
    logic [DEPTH_W-1:0] samples;
    logic [FS_KHZ_W-1:0] fs_khz;
    logic [11:0] sound_mps;
    logic signed [15:0] line_pos0;
    logic signed [15:0] line_pos_step;
    angle_t steer0;
    angle_t steer_step;
    pos_t tx_origin_x;
    pos_t tx_source_x;
    pos_t tx_source_z;
    angle_t tx_angle;
    logic signed [DELAY_OFFSET_W-1:0] delay_offset;
    logic [7:0] fnum;
    logic [DIR_COS_W-1:0] dir_cos;
    logic out_iq;
    logic [SHIFT_W-1:0] rf_shift;
    logic [4:0] decim;
    logic [6:0] iq_taps;
    logic [1:0] iq_set;
    logic [INTERP_SET_W-1:0] interp_set;
    logic [31:0] nco_step;
    logic [SHIFT_W-1:0] iq_shift;
    logic [4:0] angle;
    logic [5:0] angles;
    logic [9:0] line_base;
    logic frame_first;
    logic frame_last;
    logic [7:0] loss_cycles;
  } event_cfg_t;

  // per-context state kept by hbf_ctl from trigger to release
  typedef struct packed {
    logic triggered;
    logic skipped;
    row_t base;
    logic end_valid;
    row_t end_row;
    logic invalid;
    logic [5:0] seq_index;
    logic [15:0] trigger_count;
  } ctx_run_t;

  // registers that hold for every event
  typedef struct packed {
    logic enable;
    logic [1:0] pattern_mode;
    logic [SAMPLE_W-1:0] pattern_word;
    logic [7:0] gather_cycles;
    logic [7:0] loss_cycles;
    logic [AXI_ADDR_W-1:0] fb_base;
    logic [31:0] fb_slot_stride;
    logic [23:0] fb_line_stride;
    logic [5:0] fb_slots;
    logic [AXI_ADDR_W-1:0] desc_base;
    logic [5:0] desc_read_index;
  } global_cfg_t;

  // tables written through hbf_ctl and captured by the unit that uses them
  typedef enum logic [2:0] {
    TBL_INTERP = 3'd0,
    TBL_WINDOW = 3'd1,
    TBL_OFFSET = 3'd2,
    TBL_ELEMENT = 3'd3,
    TBL_PROBE = 3'd4,
    TBL_IQ = 3'd5
  } table_e;

  localparam int unsigned TBL_INDEX_W = 12;

  // sum, I/Q and output stream
  typedef enum logic [1:0] {
    STRM_SAMPLE = 2'd0,
    STRM_LINE_END = 2'd1,
    STRM_EVENT_START = 2'd2,
    STRM_EVENT_END = 2'd3
  } strm_kind_e;

  typedef struct packed {
    strm_kind_e kind;
    ctx_t ctx;
    line_t line;
    depth_t depth;
    line_flags_t flags;
    logic [WORD_W-1:0] data;
  } strm_t;

  function automatic logic signed [SAMPLE_W-1:0] sat_sample(input logic signed [SAMPLE_W:0] value);
    if (value > $signed({2'b00, {(SAMPLE_W - 1) {1'b1}}})) begin
      return {1'b0, {(SAMPLE_W - 1) {1'b1}}};
    end
    if (value < $signed({2'b11, {(SAMPLE_W - 1) {1'b0}}})) begin
      return {1'b1, {(SAMPLE_W - 1) {1'b0}}};
    end
    return value[SAMPLE_W-1:0];
  endfunction

  function automatic logic signed [ROW_W-1:0] row_diff(input row_t a, input row_t b);
    return $signed(a - b);
  endfunction

  // ASAP7 macros for the RAM wrappers, the fakeram7 one-port shapes first and
  // then the fakeregfile 1R1W shapes; cost is the area in um2 with the 2 um
  // placement halo
  typedef struct packed {
    int unsigned words;
    int unsigned width;
    int unsigned cost;
  } macro_shape_t;

  localparam int unsigned MACRO_KINDS = 12;
  localparam int unsigned REGFILE_FIRST = 9;
  localparam macro_shape_t MACRO_SHAPES[MACRO_KINDS] = '{
      '{64, 21, 145},
      '{64, 25, 171},
      '{64, 28, 186},
      '{128, 64, 530},
      '{256, 32, 569},
      '{256, 34, 595},
      '{2048, 39, 4151},
      '{64, 256, 1892},
      '{256, 256, 3278},
      '{32, 46, 210},
      '{64, 64, 396},
      '{128, 64, 465}
  };

  // the first of the cheapest tilings among kinds first to last
  function automatic int unsigned cheapest_macro(input int unsigned first, input int unsigned last,
                                                 input int unsigned words,
                                                 input int unsigned width);
    int unsigned best = first;
    int unsigned best_cost = 0;
    for (int unsigned kind = first; kind <= last; kind++) begin
      macro_shape_t shape = MACRO_SHAPES[kind];
      int unsigned cost = ((words + shape.words - 1) / shape.words) *
          ((width + shape.width - 1) / shape.width) * shape.cost;
      if (kind == first || cost < best_cost) begin
        best = kind;
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage
