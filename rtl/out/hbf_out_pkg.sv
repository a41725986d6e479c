package hbf_out_pkg;

  import hbf_pkg::*;

  // transfer slots and AXI limits
  localparam int unsigned OUT_SLOTS = 64;
  localparam int unsigned OUT_SLOT_W = $clog2(OUT_SLOTS);
  localparam int unsigned PTR_W = OUT_SLOT_W + 2;
  localparam int unsigned MAX_READS = 16;
  localparam int unsigned MAX_WRITES = 16;
  localparam int unsigned BEATS = BLOCK_BYTES / (AXI_DATA_W / 8);
  localparam int unsigned BEAT_W = $clog2(BEATS);
  localparam int unsigned WORDS_PER_BEAT = AXI_DATA_W / WORD_W;
  localparam int unsigned BLOCK_SHIFT = $clog2(BLOCK_BYTES);
  localparam int unsigned BLOCK_ADDR_W = AXI_ADDR_W - BLOCK_SHIFT;
  localparam int unsigned COUNT_W = $clog2(MAX_READS + 1);

  // frame buffer geometry
  localparam int unsigned LINE_INDEX_W = 11;
  localparam int unsigned BLOCK_W = DEPTH_W - $clog2(BLOCK_WORDS);
  localparam int unsigned ENTRY_W = 6;
  localparam int unsigned WORD_INDEX_W = $clog2(BLOCK_WORDS);

  localparam int unsigned BLOCK_BITS = BLOCK_BYTES * 8;

  // gather buffer, two blocks per line and one bank per word
  localparam int unsigned GATHER_BLOCKS = MAX_LINES * 2;

  // The banks are at least as deep as the smallest register-file macro, so
  // that the RAM wrapper maps them to macros at every size. With fewer than
  // 16 lines they would fall under its threshold and become flip-flops.
  localparam int unsigned GATHER_MIN_WORDS = 32;
  localparam int unsigned GATHER_WORDS =
      (GATHER_BLOCKS > GATHER_MIN_WORDS) ? GATHER_BLOCKS : GATHER_MIN_WORDS;
  localparam int unsigned GATHER_ADDR_W = $clog2(GATHER_WORDS);

  // old block buffer, one row per beat
  localparam int unsigned SLOT_ROWS = OUT_SLOTS * BEATS;

  localparam logic [3:0] AXI_CACHE = 4'b0011;
  localparam logic [2:0] AXI_PROT = 3'b000;
  localparam logic [1:0] AXI_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE = 3'($clog2(AXI_DATA_W / 8));
  localparam logic [7:0] AXI_LEN = 8'(BEATS - 1);

  typedef logic [PTR_W-1:0] slot_ptr_t;
  typedef logic [OUT_SLOT_W-1:0] out_slot_t;
  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [LINE_INDEX_W-1:0] line_index_t;
  typedef logic [BLOCK_W-1:0] block_t;

  typedef enum logic [1:0] {
    JOB_DATA = 2'd0,
    JOB_HEADER = 2'd1,
    JOB_DESC = 2'd2,
    JOB_RELEASE = 2'd3
  } job_kind_e;

  // line header, words 0 to 3 in the first beat and word 4 in the second
  typedef struct packed {
    logic [26:0] zero3;
    line_flags_t flags;
    logic [31:0] angle_mask;
    logic [1:0] zero1c;
    logic [5:0] angles;
    logic [6:0] zero1b;
    logic iq;
    logic zero1a;
    logic [DEPTH_W-1:0] samples;
    logic [15:0] frame;
    logic [4:0] zero0;
    line_index_t line;
  } header_beat_t;

  typedef struct packed {
    logic [2:0]  zero4b;
    logic [4:0]  angle;
    logic [1:0]  zero4a;
    logic [5:0]  seq_index;
    logic [15:0] trigger;
  } header_tail_t;

  typedef struct packed {
    header_tail_t tail;
    header_beat_t beat;
  } header_t;

  // descriptor, words 0 to 3 in the first beat and words 4 and 5 in the second
  typedef struct packed {
    logic [15:0] zero3;
    logic [15:0] invalid_count;
    logic [28:0] zero2;
    logic invalid_lines;
    logic incomplete;
    logic write_error;
    logic [4:0] zero1b;
    line_index_t line_span;
    logic [7:0] events;
    logic [1:0] zero1a;
    entry_t slot;
    logic [31:0] frame;
  } desc_beat_t;

  typedef struct packed {
    logic [9:0]  zero5;
    logic [5:0]  last_seq_index;
    logic [15:0] last_trigger;
    logic [9:0]  zero4;
    logic [5:0]  first_seq_index;
    logic [15:0] first_trigger;
  } desc_tail_t;

  typedef struct packed {
    desc_tail_t tail;
    desc_beat_t beat;
  } desc_t;

  // The jobs carry only the fields of a header or descriptor, and the block
  // is laid out when its slot is filled, so the job queue holds no zero bits.
  typedef struct packed {
    logic [4:0] angle;
    logic [5:0] seq_index;
    logic [15:0] trigger;
    line_flags_t flags;
    logic [5:0] angles;
    logic iq;
    logic [DEPTH_W-1:0] samples;
    logic [15:0] frame;
    line_index_t line;
  } header_fields_t;

  typedef struct packed {
    logic [5:0] last_seq_index;
    logic [15:0] last_trigger;
    logic [5:0] first_seq_index;
    logic [15:0] first_trigger;
    logic [15:0] invalid_count;
    logic incomplete;
    line_index_t line_span;
    logic [7:0] events;
    entry_t slot;
    logic [31:0] frame;
  } desc_fields_t;

  localparam int unsigned HEADER_FIELDS_W = $bits(header_fields_t);
  localparam int unsigned DESC_FIELDS_W = $bits(desc_fields_t);
  localparam int unsigned PAYLOAD_W =
      (HEADER_FIELDS_W > DESC_FIELDS_W) ? HEADER_FIELDS_W : DESC_FIELDS_W;

  // a slot fill on its way to the slot table
  typedef struct packed {
    logic valid;
    out_slot_t slot;
    job_kind_e kind;
    logic compound;
    logic iq;
    line_t line;
  } fill_meta_t;

  // one block transfer, or a context release marker, in stream order
  typedef struct packed {
    job_kind_e kind;
    logic compound;
    logic iq;
    line_t line;
    logic half;
    logic [WORD_INDEX_W:0] words;
    block_t block;
    entry_t entry;
    line_index_t line_index;
    ctx_t ctx;
    logic [PAYLOAD_W-1:0] payload;
  } job_t;

  function automatic logic [WORD_W-1:0] add_rf(input logic [WORD_W-1:0] old_word,
                                               input logic [WORD_W-1:0] new_word);
    logic signed [  RF_W:0] sum;
    logic signed [RF_W-1:0] result;
    sum = $signed({old_word[RF_W-1], old_word[RF_W-1:0]}) +
        $signed({new_word[RF_W-1], new_word[RF_W-1:0]});
    if (sum[RF_W] != sum[RF_W-1]) begin
      result = sum[RF_W] ? {1'b1, {(RF_W - 1) {1'b0}}} : {1'b0, {(RF_W - 1) {1'b1}}};
    end else begin
      result = sum[RF_W-1:0];
    end
    return {{(WORD_W - RF_W) {result[RF_W-1]}}, result};
  endfunction

  function automatic logic [IQ_W-1:0] add_half(input logic [IQ_W-1:0] old_half,
                                               input logic [IQ_W-1:0] new_half);
    logic [IQ_W:0] sum;
    sum = {old_half[IQ_W-1], old_half} + {new_half[IQ_W-1], new_half};
    if (sum[IQ_W] != sum[IQ_W-1]) begin
      return sum[IQ_W] ? {1'b1, {(IQ_W - 1) {1'b0}}} : {1'b0, {(IQ_W - 1) {1'b1}}};
    end
    return sum[IQ_W-1:0];
  endfunction

  function automatic logic [WORD_W-1:0] add_iq(input logic [WORD_W-1:0] old_word,
                                               input logic [WORD_W-1:0] new_word);
    return {
      add_half(old_word[WORD_W-1:IQ_W], new_word[WORD_W-1:IQ_W]),
      add_half(old_word[IQ_W-1:0], new_word[IQ_W-1:0])
    };
  endfunction

  // Header fields merged by a later angle, the rest is replaced. Only the merged
  // fields of the old header are read, so the unused-bit lint is off here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic header_beat_t merge_header(
      input header_beat_t old_beat, input header_beat_t new_beat, input logic read_error);
    header_beat_t merged;
    merged = new_beat;
    if (old_beat.samples > new_beat.samples) begin
      merged.samples = old_beat.samples;
    end
    merged.angle_mask = old_beat.angle_mask | new_beat.angle_mask;
    merged.flags = old_beat.flags | new_beat.flags;
    merged.flags.read_error = merged.flags.read_error || read_error;
    return merged;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic header_t header_block(input header_fields_t fields);
    header_t header;
    header = '0;
    header.beat.line = fields.line;
    header.beat.frame = fields.frame;
    header.beat.samples = fields.samples;
    header.beat.iq = fields.iq;
    header.beat.angles = fields.angles;
    header.beat.angle_mask = 32'd1 << fields.angle;
    header.beat.flags = fields.flags;
    header.tail.trigger = fields.trigger;
    header.tail.seq_index = fields.seq_index;
    header.tail.angle = fields.angle;
    return header;
  endfunction

  function automatic desc_t desc_block(input desc_fields_t fields);
    desc_t desc;
    desc = '0;
    desc.beat.frame = fields.frame;
    desc.beat.slot = fields.slot;
    desc.beat.events = fields.events;
    desc.beat.line_span = fields.line_span;
    desc.beat.incomplete = fields.incomplete;
    desc.beat.invalid_lines = fields.invalid_count != '0;
    desc.beat.invalid_count = fields.invalid_count;
    desc.tail.first_trigger = fields.first_trigger;
    desc.tail.first_seq_index = fields.first_seq_index;
    desc.tail.last_trigger = fields.last_trigger;
    desc.tail.last_seq_index = fields.last_seq_index;
    return desc;
  endfunction

  function automatic desc_beat_t mark_write_error(input desc_beat_t beat, input logic error);
    desc_beat_t marked;
    marked = beat;
    marked.write_error = error;
    return marked;
  endfunction

endpackage
