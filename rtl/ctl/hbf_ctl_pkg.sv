package hbf_ctl_pkg;

  import hbf_pkg::*;

  localparam logic [31:0] ID_VALUE = 32'h4842_4600;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // register offsets, word aligned
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_VERSION = 16'h0004;
  localparam logic [15:0] REG_CONFIG = 16'h0008;
  localparam logic [15:0] REG_CTRL = 16'h0010;
  localparam logic [15:0] REG_STATUS = 16'h0014;
  localparam logic [15:0] REG_IRQ_MASK = 16'h0018;
  localparam logic [15:0] REG_PATTERN = 16'h0020;
  localparam logic [15:0] REG_TIMING = 16'h0024;
  localparam logic [15:0] REG_FB_BASE_LO = 16'h0030;
  localparam logic [15:0] REG_FB_BASE_HI = 16'h0034;
  localparam logic [15:0] REG_FB_SLOT_STRIDE = 16'h0038;
  localparam logic [15:0] REG_FB_LINE_STRIDE = 16'h003C;
  localparam logic [15:0] REG_FB_SLOTS = 16'h0040;
  localparam logic [15:0] REG_DESC_BASE_LO = 16'h0044;
  localparam logic [15:0] REG_DESC_BASE_HI = 16'h0048;
  localparam logic [15:0] REG_DESC_READ_INDEX = 16'h004C;
  localparam logic [15:0] REG_DESC_WRITE_INDEX = 16'h0050;
  localparam logic [15:0] REG_SEQ_LEN = 16'h0060;
  localparam logic [15:0] REG_SEQ_STATUS = 16'h0064;
  localparam logic [15:0] REG_SWAP_STATUS = 16'h0070;
  localparam logic [15:0] REG_SWAP_TRIGGER = 16'h0074;
  localparam logic [15:0] REG_CHECK_SPAN = 16'h0078;
  localparam logic [15:0] REG_TRIGGER_COUNT = 16'h0080;
  localparam logic [15:0] REG_SKIP_COUNT = 16'h0084;
  localparam logic [15:0] REG_DROP_COUNT = 16'h0088;
  localparam logic [15:0] REG_FRAME_COUNT = 16'h008C;
  localparam logic [15:0] REG_CTX_STATE = 16'h0090;
  localparam logic [15:0] REG_ENGINE_STATE = 16'h0094;
  localparam logic [15:0] REG_HOLD_DELAY = 16'h00D0;
  localparam logic [15:0] REG_FIGURE_INDEX = 16'h00D4;
  localparam logic [15:0] REG_FIGURE_ENGINE = 16'h00D8;
  localparam logic [15:0] REG_FIGURE_HEADROOM = 16'h00DC;
  localparam logic [15:0] REG_FIGURE_TERMS = 16'h00E0;
  localparam logic [15:0] REG_FIGURE_REACH = 16'h00E4;
  localparam logic [15:0] REG_CHAN_MASK = 16'h00A0;
  localparam logic [15:0] REG_PATTERN_CHAN = 16'h00B0;
  localparam int unsigned CHAN_WORDS = 4;

  // address pages of the tables and the event table
  localparam logic [3:0] PAGE_REGS = 4'h0;
  localparam logic [3:0] PAGE_INTERP = 4'h1;
  localparam logic [3:0] PAGE_WINDOW = 4'h2;
  localparam logic [3:0] PAGE_OFFSET = 4'h3;
  localparam logic [3:0] PAGE_PROBE = 4'h4;
  localparam logic [3:0] PAGE_IQ = 4'h5;
  localparam logic [3:0] PAGE_ELEMENT_LO = 4'h6;
  localparam logic [3:0] PAGE_ELEMENT_HI = 4'h7;
  localparam logic [3:0] PAGE_EVENT = 4'h8;

  localparam int unsigned INTERP_SET_WORDS = INTERP_ROWS * TAPS;
  localparam int unsigned WINDOW_WORDS = WINDOW_ENTRIES;
  localparam int unsigned OFFSET_WORDS = CHANNELS;
  localparam int unsigned PROBE_WORDS = PROBES * 4;
  localparam int unsigned IQ_WORDS = IQ_SETS * IQ_TAPS;
  localparam int unsigned ELEMENT_WORDS = PROBES * MAX_ELEMENTS * 4;

  // event table
  localparam int unsigned SEQ_ENTRIES = 64;
  localparam int unsigned ENTRY_W = $clog2(SEQ_ENTRIES);
  localparam int unsigned SEQ_LEN_W = ENTRY_W + 1;
  localparam int unsigned EVENT_WORDS = 16;
  localparam int unsigned EVENT_WORD_W = $clog2(EVENT_WORDS);
  localparam int unsigned EVENT_USED_WORDS = 13;
  localparam int unsigned EVT_ADDR_W = ENTRY_W + EVENT_WORD_W;
  localparam int unsigned BANK_WORDS_EVT = SEQ_ENTRIES * EVENT_WORDS;

  // status bits
  localparam int unsigned ST_PATTERN_ERROR = 0;
  localparam int unsigned ST_PORT_LOST = 1;
  localparam int unsigned ST_REALIGNED = 2;
  localparam int unsigned ST_SKIPPED = 3;
  localparam int unsigned ST_SWAP_REFUSED = 4;
  localparam int unsigned ST_SWAP_DONE = 5;
  localparam int unsigned ST_FRAME_WRITTEN = 6;
  localparam int unsigned ST_FRAME_DROPPED = 7;
  localparam int unsigned ST_READ_ERROR = 8;
  localparam int unsigned ST_WRITE_ERROR = 9;
  localparam int unsigned ST_PORT_MISSING = 10;
  localparam int unsigned STATUS_W = 11;

  typedef enum logic [1:0] {
    SWAP_NONE = 2'd0,
    SWAP_ACCEPTED = 2'd1,
    SWAP_REFUSED = 2'd2
  } swap_result_e;

  typedef enum logic [3:0] {
    REASON_NONE = 4'd0,
    REASON_SEQ_LEN = 4'd1,
    REASON_LINES = 4'd2,
    REASON_RATE = 4'd3,
    REASON_SAMPLES = 4'd4,
    REASON_FS = 4'd5,
    REASON_FNUM = 4'd6,
    REASON_DECIM = 4'd7,
    REASON_TAPS = 4'd8,
    REASON_TX_MODE = 4'd9,
    REASON_SPAN = 4'd10,
    REASON_LAG = 4'd11
  } check_reason_e;

  // hold-off figures of an entry in core cycles, and its reach in rows
  localparam int unsigned FIGURE_W = 24;
  localparam int unsigned PREP_W = 12;
  localparam int unsigned CHANGE_W = 10;
  localparam int unsigned CORE_KHZ = 333333;
  localparam int unsigned FIGURE_ADDR_W = ENTRY_W + 1;
  localparam int unsigned FIGURE_WORDS = 2 * SEQ_ENTRIES;

  typedef struct packed {
    logic [FIGURE_W-1:0] engine;
    logic [FIGURE_W-1:0] headroom;
    logic [PREP_W-1:0]   prep;
    logic [CHANGE_W-1:0] change;
    reach_t              reach;
  } figure_t;

  // hold-off state, cycles after the last bound trigger
  localparam int unsigned GAP_W = 26;
  localparam int unsigned HOLD_W = 29;

  // checker limits
  localparam int unsigned SAMPLES_MAX = 16384;
  localparam int unsigned FS_KHZ_MIN = 10000;
  localparam int unsigned FS_KHZ_MAX = 40000;
  localparam int unsigned FNUM_MIN = 16;
  localparam int unsigned FNUM_MAX = 128;
  localparam int unsigned DECIM_MAX = 16;
  localparam int unsigned TAPS_MAX = 64;

  // place one table word into an event entry
  function automatic event_cfg_t event_set_word(
      input event_cfg_t cfg, input logic [EVENT_WORD_W-1:0] word, input logic [31:0] data);
    event_cfg_t next;
    next = cfg;
    case (word)
      4'd0: begin
        next.lines = data[5:0];
        next.probe = data[9:8];
        next.tx_mode = tx_mode_e'(data[13:12]);
        next.frame_first = data[16];
        next.frame_last = data[17];
        next.out_iq = data[18];
        next.loss_cycles = data[31:24];
      end
      4'd1: begin
        next.samples = data[DEPTH_W-1:0];
        next.fs_khz  = data[31:16];
      end
      4'd2: begin
        next.fnum = data[7:0];
        next.decim = data[12:8];
        next.iq_taps = data[22:16];
        next.iq_set = data[25:24];
        next.interp_set = data[26];
      end
      4'd3: begin
        next.sound_mps = data[11:0];
        next.dir_cos   = data[31:16];
      end
      4'd4: begin
        next.line_pos0 = data[15:0];
        next.line_pos_step = data[31:16];
      end
      4'd5: begin
        next.steer0 = data[15:0];
        next.steer_step = data[31:16];
      end
      4'd6: next.tx_origin_x = data[POS_W-1:0];
      4'd7: next.tx_source_x = data[POS_W-1:0];
      4'd8: next.tx_source_z = data[POS_W-1:0];
      4'd9: begin
        next.tx_angle = data[15:0];
        next.delay_offset = data[31:16];
      end
      4'd10: next.nco_step = data;
      4'd11: begin
        next.rf_shift = data[SHIFT_W-1:0];
        next.iq_shift = data[8+:SHIFT_W];
      end
      4'd12: begin
        next.angle = data[4:0];
        next.angles = data[13:8];
        next.line_base = data[25:16];
      end
      default: ;
    endcase
    return next;
  endfunction

endpackage
