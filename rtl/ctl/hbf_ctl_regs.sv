module hbf_ctl_regs
  import hbf_pkg::*;
  import hbf_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hbf_axil_if.slave axil,

    // configuration out
    output global_cfg_t glb,
    output logic [CHANNELS-1:0] chan_mask,
    output logic [SEQ_LEN_W-1:0] seq_len,
    output logic swap_request,

    // table broadcast
    output logic tbl_valid,
    output table_e tbl_id,
    output logic [TBL_INDEX_W-1:0] tbl_index,
    output logic [31:0] tbl_data,

    // shadow event table
    input logic table_busy,
    output logic evt_we,
    output logic [EVT_ADDR_W-1:0] evt_waddr,
    output logic [31:0] evt_wdata,
    output logic evt_re,
    output logic [EVT_ADDR_W-1:0] evt_raddr,
    input logic [31:0] evt_rdata,

    // status causes
    input logic [CHANNELS-1:0] pattern_error,
    input logic port_lost,
    input logic realigned,
    input logic port_missing,
    input logic skipped,
    input logic swap_refused,
    input logic swap_done,
    input logic desc_written,
    input logic [5:0] desc_write_index,
    input logic frame_dropped,
    input logic read_error,
    input logic write_error,

    // read-only views
    input logic [31:0] seq_status,
    input logic [31:0] swap_status,
    input logic [31:0] swap_trigger,
    input logic [31:0] check_span,
    input logic [31:0] trigger_count,
    input logic [31:0] ctx_state,
    input logic [31:0] engine_state,
    input logic [31:0] hold_delay,

    // hold-off figures of one entry
    output logic [ENTRY_W-1:0] figure_index,
    output logic figure_shadow,
    output logic figure_load,
    input figure_t figure_view,

    output logic irq
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned CHAN_PAD = CHAN_WORDS * 32;
  localparam logic [7:0] GATHER_RESET = 8'd16;
  localparam logic [7:0] LOSS_RESET = 8'd48;

  typedef struct packed {
    logic mapped;
    logic is_table;
    table_e table_id;
    logic [TBL_INDEX_W-1:0] index;
    logic is_event;
  } decode_t;

  // bus state
  logic live;
  logic wr_stage;
  logic [AXIL_ADDR_W-1:2] wr_addr;
  logic [31:0] wr_data;
  logic [3:0] wr_strb;
  logic rd_stage;
  logic rd_ram;
  logic [AXIL_ADDR_W-1:2] rd_addr;
  logic aw_fire;
  logic ar_fire;

  // registers
  logic enable;
  logic [STATUS_W-1:0] status;
  logic [STATUS_W-1:0] irq_mask;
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
  logic [5:0] desc_write_seen;
  logic [31:0] skip_count;
  logic [31:0] drop_count;
  logic [31:0] frame_count;
  logic [CHANNELS-1:0] mask_bits;
  logic [CHANNELS-1:0] pattern_chan;

  decode_t wr_dec;
  logic rd_window_ok;
  logic rd_is_event;
  logic wr_reg_ok;
  logic rd_reg_ok;
  logic [31:0] rd_reg_value;
  logic [31:0] strb_mask;
  logic [STATUS_W-1:0] status_set;
  logic [STATUS_W-1:0] status_clear;
  logic [CHAN_PAD-1:0] mask_padded;
  logic [CHAN_PAD-1:0] pattern_padded;

  // address decode shared by reads and writes
  function automatic logic window_mapped(input logic [AXIL_ADDR_W-1:2] addr, input logic busy);
    logic [10:0] word;
    word = addr[12:2];
    case (addr[15:12])
      PAGE_INTERP: return 32'(word[7:0]) < INTERP_SET_WORDS && 32'(word[9:8]) < INTERP_SETS;
      PAGE_WINDOW: return 32'(word[9:0]) < WINDOW_WORDS;
      PAGE_OFFSET: return 32'(word[9:0]) < OFFSET_WORDS;
      PAGE_PROBE: return 32'(word[9:0]) < PROBE_WORDS;
      PAGE_IQ: return 32'(word[9:0]) < IQ_WORDS;
      PAGE_ELEMENT_LO, PAGE_ELEMENT_HI: return 32'(word) < ELEMENT_WORDS;
      PAGE_EVENT: return !busy;
      default: return 1'b0;
    endcase
  endfunction

  function automatic decode_t decode(input logic [AXIL_ADDR_W-1:2] addr, input logic busy);
    decode_t result;
    result = '0;
    result.mapped = window_mapped(addr, busy);
    result.index = TBL_INDEX_W'(addr[11:2]);
    result.table_id = TBL_INTERP;
    case (addr[15:12])
      PAGE_INTERP: result.is_table = 1'b1;
      PAGE_WINDOW: begin
        result.is_table = 1'b1;
        result.table_id = TBL_WINDOW;
      end
      PAGE_OFFSET: begin
        result.is_table = 1'b1;
        result.table_id = TBL_OFFSET;
      end
      PAGE_PROBE: begin
        result.is_table = 1'b1;
        result.table_id = TBL_PROBE;
      end
      PAGE_IQ: begin
        result.is_table = 1'b1;
        result.table_id = TBL_IQ;
      end
      PAGE_ELEMENT_LO, PAGE_ELEMENT_HI: begin
        result.is_table = 1'b1;
        result.table_id = TBL_ELEMENT;
        result.index = TBL_INDEX_W'(addr[12:2]);
      end
      PAGE_EVENT: result.is_event = 1'b1;
      default: ;
    endcase
    return result;
  endfunction

  function automatic logic reg_mapped(input logic [AXIL_ADDR_W-1:2] addr);
    logic [AXIL_ADDR_W-1:0] word;
    word = {addr, 2'b00};
    case (word)
      REG_ID, REG_VERSION, REG_CONFIG, REG_CTRL, REG_STATUS, REG_IRQ_MASK, REG_PATTERN, REG_TIMING,
          REG_FB_BASE_LO, REG_FB_BASE_HI, REG_FB_SLOT_STRIDE, REG_FB_LINE_STRIDE, REG_FB_SLOTS,
          REG_DESC_BASE_LO, REG_DESC_BASE_HI, REG_DESC_READ_INDEX, REG_DESC_WRITE_INDEX,
          REG_SEQ_LEN, REG_SEQ_STATUS, REG_SWAP_STATUS, REG_SWAP_TRIGGER, REG_CHECK_SPAN,
          REG_TRIGGER_COUNT,
          REG_SKIP_COUNT, REG_DROP_COUNT, REG_FRAME_COUNT, REG_CTX_STATE, REG_ENGINE_STATE,
          REG_HOLD_DELAY, REG_FIGURE_INDEX, REG_FIGURE_ENGINE, REG_FIGURE_HEADROOM, REG_FIGURE_TERMS,
          REG_FIGURE_REACH,
          REG_CHAN_MASK, REG_CHAN_MASK + 16'd4, REG_CHAN_MASK + 16'd8, REG_CHAN_MASK + 16'd12,
          REG_PATTERN_CHAN, REG_PATTERN_CHAN + 16'd4, REG_PATTERN_CHAN + 16'd8,
          REG_PATTERN_CHAN + 16'd12:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // write channel
  // Every ready and valid of the slave also takes rst_n itself, because the
  // registers behind them keep their values from before the reset until the
  // first edge that samples rst_n low, and no handshake may pass at that edge.
  logic bvalid_q;
  logic rvalid_q;

  assign aw_fire = rst_n && live && axil.awvalid && axil.wvalid && !wr_stage && !bvalid_q;
  assign axil.awready = aw_fire;
  assign axil.wready = aw_fire;
  assign axil.bvalid = rst_n && bvalid_q;

  assign wr_dec = decode(wr_addr, table_busy);
  assign wr_reg_ok = (wr_addr[15:12] == PAGE_REGS) && reg_mapped(wr_addr);
  assign strb_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= 1'b0;
      wr_stage <= 1'b0;
      wr_addr <= '0;
      wr_data <= '0;
      wr_strb <= '0;
      bvalid_q <= 1'b0;
      axil.bresp <= RESP_OKAY;
    end else begin
      live <= 1'b1;

      if (aw_fire) begin
        wr_stage <= 1'b1;
        wr_addr  <= axil.awaddr[AXIL_ADDR_W-1:2];
        wr_data  <= axil.wdata;
        wr_strb  <= axil.wstrb;
      end else if (wr_stage) begin
        wr_stage <= 1'b0;
      end

      if (wr_stage) begin
        bvalid_q   <= 1'b1;
        axil.bresp <= (wr_reg_ok || wr_dec.mapped) ? RESP_OKAY : RESP_SLVERR;
      end else if (axil.bready) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  // table broadcast and event table write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tbl_valid <= 1'b0;
      tbl_id <= TBL_INTERP;
      tbl_index <= '0;
      tbl_data <= '0;
    end else begin
      tbl_valid <= wr_stage && wr_dec.is_table && wr_dec.mapped;
      if (wr_stage && wr_dec.is_table && wr_dec.mapped) begin
        tbl_id <= wr_dec.table_id;
        tbl_index <= wr_dec.index;
        tbl_data <= wr_data;
      end
    end
  end

  assign evt_we = wr_stage && wr_dec.is_event && wr_dec.mapped;
  assign evt_waddr = wr_addr[EVT_ADDR_W+1:2];
  assign evt_wdata = wr_data;

  function automatic logic reg_write(input logic stage, input logic ok,
                                     input logic [AXIL_ADDR_W-1:2] addr, input logic [15:0] offset);
    return stage && ok && ({addr, 2'b00} == offset);
  endfunction

  // status causes
  always_comb begin
    status_set = '0;
    status_set[ST_PATTERN_ERROR] = |pattern_error;
    status_set[ST_PORT_LOST] = port_lost;
    status_set[ST_REALIGNED] = realigned;
    status_set[ST_SKIPPED] = skipped;
    status_set[ST_SWAP_REFUSED] = swap_refused;
    status_set[ST_SWAP_DONE] = swap_done;
    status_set[ST_FRAME_WRITTEN] = desc_written;
    status_set[ST_FRAME_DROPPED] = frame_dropped;
    status_set[ST_READ_ERROR] = read_error;
    status_set[ST_WRITE_ERROR] = write_error;
    status_set[ST_PORT_MISSING] = port_missing;
  end

  assign status_clear = reg_write(
      wr_stage, wr_reg_ok, wr_addr, REG_STATUS
  ) ? STATUS_W'(wr_data & strb_mask) : '0;

  // read-write registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= 1'b0;
      swap_request <= 1'b0;
      status <= '0;
      irq_mask <= '0;
      pattern_mode <= '0;
      pattern_word <= '0;
      gather_cycles <= GATHER_RESET;
      loss_cycles <= LOSS_RESET;
      fb_base <= '0;
      fb_slot_stride <= '0;
      fb_line_stride <= '0;
      fb_slots <= '0;
      desc_base <= '0;
      desc_read_index <= '0;
      seq_len <= '0;
      figure_index <= '0;
      figure_shadow <= 1'b0;
      irq <= 1'b0;
    end else begin
      swap_request <= 1'b0;
      status <= (status & ~status_clear) | status_set;
      irq <= |(status & irq_mask);

      if (reg_write(wr_stage, wr_reg_ok, wr_addr, REG_CTRL)) begin
        if (wr_strb[0]) begin
          enable <= wr_data[0];
          swap_request <= wr_data[1];
        end
      end
      if (reg_write(wr_stage, wr_reg_ok, wr_addr, REG_IRQ_MASK)) begin
        irq_mask <= STATUS_W'(merge(32'(irq_mask), wr_data, strb_mask));
      end
      if (reg_write(wr_stage, wr_reg_ok, wr_addr, REG_PATTERN)) begin
        if (wr_strb[0]) begin
          pattern_mode <= wr_data[1:0];
        end
        pattern_word <= SAMPLE_W'(merge(32'(pattern_word), wr_data >> 16, strb_mask >> 16));
      end
      if (reg_write(wr_stage, wr_reg_ok, wr_addr, REG_TIMING)) begin
        if (wr_strb[0]) begin
          gather_cycles <= wr_data[7:0];
        end
        if (wr_strb[1]) begin
          loss_cycles <= wr_data[15:8];
        end
      end
      if (reg_write(wr_stage, wr_reg_ok, wr_addr, REG_FB_BASE_LO)) begin
        fb_base[31:0] <= merge(fb_base[31:0], wr_data, strb_mask);
      end
      if (reg_write(wr_stage, wr_reg_ok, wr_addr, REG_FB_BASE_HI) && wr_strb[0]) begin
        fb_base[AXI_ADDR_W-1:32] <= wr_data[AXI_ADDR_W-33:0];
      end
      if (reg_write(wr_stage, wr_reg_ok, wr_addr, REG_FB_SLOT_STRIDE)) begin
        fb_slot_stride <= merge(fb_slot_stride, wr_data, strb_mask);
      end
      if (reg_write(wr_stage, wr_reg_ok, wr_addr, REG_FB_LINE_STRIDE)) begin
        fb_line_stride <= 24'(merge(32'(fb_line_stride), wr_data, strb_mask));
      end
      if (reg_write(wr_stage, wr_reg_ok, wr_addr, REG_FB_SLOTS) && wr_strb[0]) begin
        fb_slots <= wr_data[5:0];
      end
      if (reg_write(wr_stage, wr_reg_ok, wr_addr, REG_DESC_BASE_LO)) begin
        desc_base[31:0] <= merge(desc_base[31:0], wr_data, strb_mask);
      end
      if (reg_write(wr_stage, wr_reg_ok, wr_addr, REG_DESC_BASE_HI) && wr_strb[0]) begin
        desc_base[AXI_ADDR_W-1:32] <= wr_data[AXI_ADDR_W-33:0];
      end
      if (reg_write(wr_stage, wr_reg_ok, wr_addr, REG_DESC_READ_INDEX) && wr_strb[0]) begin
        desc_read_index <= wr_data[5:0];
      end
      if (reg_write(wr_stage, wr_reg_ok, wr_addr, REG_SEQ_LEN) && wr_strb[0]) begin
        seq_len <= wr_data[SEQ_LEN_W-1:0];
      end
      if (reg_write(wr_stage, wr_reg_ok, wr_addr, REG_FIGURE_INDEX)) begin
        if (wr_strb[0]) begin
          figure_index <= wr_data[ENTRY_W-1:0];
        end
        if (wr_strb[1]) begin
          figure_shadow <= wr_data[8];
        end
      end
    end
  end

  // the figures are loaded after the index has changed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      figure_load <= 1'b0;
    end else begin
      figure_load <= reg_write(wr_stage, wr_reg_ok, wr_addr, REG_FIGURE_INDEX);
    end
  end

  // channel mask and per-channel pattern errors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_bits <= '0;
      pattern_chan <= '0;
    end else begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        if (reg_write(
                wr_stage, wr_reg_ok, wr_addr, REG_CHAN_MASK + 16'(4 * (ch / 32))
            ) && wr_strb[(ch%32)/8]) begin
          mask_bits[ch] <= wr_data[ch%32];
        end
        if ((reg_write(
                wr_stage, wr_reg_ok, wr_addr, REG_PATTERN_CHAN + 16'(4 * (ch / 32))
            ) && wr_strb[(ch%32)/8] && wr_data[ch%32])) begin
          pattern_chan[ch] <= 1'b0;
        end
        if (pattern_error[ch]) begin
          pattern_chan[ch] <= 1'b1;
        end
      end
    end
  end

  assign mask_padded = CHAN_PAD'(mask_bits);
  assign pattern_padded = CHAN_PAD'(pattern_chan);
  assign chan_mask = mask_bits;

  // counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skip_count <= '0;
      drop_count <= '0;
      frame_count <= '0;
      desc_write_seen <= '0;
    end else begin
      if (skipped) begin
        skip_count <= skip_count + 32'd1;
      end
      if (frame_dropped) begin
        drop_count <= drop_count + 32'd1;
      end
      if (desc_written) begin
        frame_count <= frame_count + 32'd1;
        desc_write_seen <= desc_write_index;
      end
    end
  end

  // global configuration
  always_comb begin
    glb = '0;
    glb.enable = enable;
    glb.pattern_mode = pattern_mode;
    glb.pattern_word = pattern_word;
    glb.gather_cycles = gather_cycles;
    glb.loss_cycles = loss_cycles;
    glb.fb_base = fb_base;
    glb.fb_slot_stride = fb_slot_stride;
    glb.fb_line_stride = fb_line_stride;
    glb.fb_slots = fb_slots;
    glb.desc_base = desc_base;
    glb.desc_read_index = desc_read_index;
  end

  // read channel
  assign ar_fire = rst_n && live && axil.arvalid && !rd_stage && !rd_ram && !rvalid_q;
  assign axil.arready = ar_fire;
  assign axil.rvalid = rst_n && rvalid_q;

  assign rd_window_ok = window_mapped(rd_addr, table_busy);
  assign rd_is_event = (rd_addr[15:12] == PAGE_EVENT);
  assign rd_reg_ok = (rd_addr[15:12] == PAGE_REGS) && reg_mapped(rd_addr);

  always_comb begin
    rd_reg_value = '0;
    case ({
      rd_addr, 2'b00
    })
      REG_ID: rd_reg_value = ID_VALUE;
      REG_VERSION: rd_reg_value = VERSION_VALUE;
      REG_CONFIG: rd_reg_value = {8'(CONTEXTS), 8'(SLOTS), 8'(ENGINES), 8'(GROUPS)};
      REG_CTRL: rd_reg_value = {31'd0, enable};
      REG_STATUS: rd_reg_value = 32'(status);
      REG_IRQ_MASK: rd_reg_value = 32'(irq_mask);
      REG_PATTERN: rd_reg_value = {2'd0, pattern_word, 14'd0, pattern_mode};
      REG_TIMING: rd_reg_value = {16'd0, loss_cycles, gather_cycles};
      REG_FB_BASE_LO: rd_reg_value = fb_base[31:0];
      REG_FB_BASE_HI: rd_reg_value = 32'(fb_base[AXI_ADDR_W-1:32]);
      REG_FB_SLOT_STRIDE: rd_reg_value = fb_slot_stride;
      REG_FB_LINE_STRIDE: rd_reg_value = 32'(fb_line_stride);
      REG_FB_SLOTS: rd_reg_value = 32'(fb_slots);
      REG_DESC_BASE_LO: rd_reg_value = desc_base[31:0];
      REG_DESC_BASE_HI: rd_reg_value = 32'(desc_base[AXI_ADDR_W-1:32]);
      REG_DESC_READ_INDEX: rd_reg_value = 32'(desc_read_index);
      REG_DESC_WRITE_INDEX: rd_reg_value = 32'(desc_write_seen);
      REG_SEQ_LEN: rd_reg_value = 32'(seq_len);
      REG_SEQ_STATUS: rd_reg_value = seq_status;
      REG_SWAP_STATUS: rd_reg_value = swap_status;
      REG_SWAP_TRIGGER: rd_reg_value = swap_trigger;
      REG_CHECK_SPAN: rd_reg_value = check_span;
      REG_TRIGGER_COUNT: rd_reg_value = trigger_count;
      REG_SKIP_COUNT: rd_reg_value = skip_count;
      REG_DROP_COUNT: rd_reg_value = drop_count;
      REG_FRAME_COUNT: rd_reg_value = frame_count;
      REG_CTX_STATE: rd_reg_value = ctx_state;
      REG_ENGINE_STATE: rd_reg_value = engine_state;
      REG_HOLD_DELAY: rd_reg_value = hold_delay;
      REG_FIGURE_INDEX: rd_reg_value = {23'd0, figure_shadow, 2'd0, figure_index};
      REG_FIGURE_ENGINE: rd_reg_value = 32'(figure_view.engine);
      REG_FIGURE_HEADROOM: rd_reg_value = 32'(figure_view.headroom);
      REG_FIGURE_TERMS: rd_reg_value = {6'd0, figure_view.change, 4'd0, figure_view.prep};
      REG_FIGURE_REACH: rd_reg_value = 32'(figure_view.reach);
      REG_CHAN_MASK: rd_reg_value = mask_padded[31:0];
      REG_CHAN_MASK + 16'd4: rd_reg_value = mask_padded[63:32];
      REG_CHAN_MASK + 16'd8: rd_reg_value = mask_padded[95:64];
      REG_CHAN_MASK + 16'd12: rd_reg_value = mask_padded[127:96];
      REG_PATTERN_CHAN: rd_reg_value = pattern_padded[31:0];
      REG_PATTERN_CHAN + 16'd4: rd_reg_value = pattern_padded[63:32];
      REG_PATTERN_CHAN + 16'd8: rd_reg_value = pattern_padded[95:64];
      REG_PATTERN_CHAN + 16'd12: rd_reg_value = pattern_padded[127:96];
      default: rd_reg_value = '0;
    endcase
  end

  assign evt_re = rd_stage && rd_is_event && rd_window_ok;
  assign evt_raddr = rd_addr[EVT_ADDR_W+1:2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_stage <= 1'b0;
      rd_ram <= 1'b0;
      rd_addr <= '0;
      rvalid_q <= 1'b0;
      axil.rdata <= '0;
      axil.rresp <= RESP_OKAY;
    end else begin
      if (ar_fire) begin
        rd_addr <= axil.araddr[AXIL_ADDR_W-1:2];
      end
      rd_stage <= ar_fire;
      rd_ram   <= evt_re;

      if (rd_stage && !evt_re) begin
        rvalid_q    <= 1'b1;
        axil.rresp  <= (rd_reg_ok || rd_window_ok) ? RESP_OKAY : RESP_SLVERR;
        axil.rdata  <= rd_reg_ok ? rd_reg_value : '0;
      end else if (rd_ram) begin
        rvalid_q    <= 1'b1;
        axil.rresp  <= RESP_OKAY;
        axil.rdata  <= evt_rdata;
      end else if (axil.rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

endmodule
