module hbf_out_xfer
  import hbf_pkg::*;
  import hbf_out_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [AXI_ADDR_W-1:0] fb_base,
    input logic [31:0] fb_slot_stride,
    input logic [23:0] fb_line_stride,
    input logic [AXI_ADDR_W-1:0] desc_base,
    output logic release_valid,
    output ctx_t release_ctx,
    output logic read_error,
    output logic write_error,
    output logic desc_written,
    hbf_out_job_if.xfer jobs,
    hbf_axi_if.master axi
);

  localparam int unsigned W_DEPTH = 4;
  localparam int unsigned W_PTR_W = $clog2(W_DEPTH);
  localparam int unsigned READ_PTR_W = $clog2(MAX_READS);
  localparam int unsigned RELEASE_DEPTH = CONTEXTS;
  localparam int unsigned RELEASE_PTR_W = $clog2(RELEASE_DEPTH);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS - 1);

  // slot table
  job_kind_e slot_kind_q[OUT_SLOTS];
  logic [OUT_SLOTS-1:0] slot_compound_q;
  logic [OUT_SLOTS-1:0] slot_iq_q;
  line_t slot_line_q[OUT_SLOTS];
  logic [BLOCK_ADDR_W-1:0] slot_addr_q[OUT_SLOTS];
  logic [OUT_SLOTS-1:0] slot_read_done_q;
  logic [OUT_SLOTS-1:0] slot_read_error_q;
  logic [OUT_SLOTS-1:0] slot_line_error_q;
  logic [OUT_SLOTS-1:0] slot_write_error_q;

  slot_ptr_t fill_ptr_q;
  slot_ptr_t commit_ptr_q;
  slot_ptr_t pass_ptr_q;
  slot_ptr_t aw_ptr_q;
  slot_ptr_t w_ptr_q;
  slot_ptr_t b_ptr_q;

  // job intake, one job per cycle
  logic slot_free;
  logic release_room;
  logic job_take;
  logic fill_start;
  logic release_push;
  slot_ptr_t fill_used;

  assign fill_used = fill_ptr_q - b_ptr_q;
  assign slot_free = fill_used < slot_ptr_t'(OUT_SLOTS);
  assign jobs.ready = (jobs.job.kind == JOB_RELEASE) ? release_room : slot_free;
  assign job_take = jobs.valid && jobs.ready;
  assign fill_start = job_take && jobs.job.kind != JOB_RELEASE;
  assign release_push = job_take && jobs.job.kind == JOB_RELEASE;

  // the gather block is read as the job is taken, which frees it for the next block
  assign jobs.gather_read = fill_start && jobs.job.kind == JOB_DATA;
  assign jobs.gather_addr = GATHER_ADDR_W'({jobs.job.line, jobs.job.half});
  assign jobs.free_valid = jobs.gather_read;
  assign jobs.free_line = jobs.job.line;
  assign jobs.free_half = jobs.job.half;

  fill_meta_t data_stage_q;
  job_kind_e data_kind_q;
  logic [WORD_INDEX_W:0] data_words_q;
  block_t data_block_q;
  entry_t data_entry_q;
  line_index_t data_line_index_q;
  logic [PAYLOAD_W-1:0] data_payload_q;

  always_ff @(posedge clk) begin
    if (fill_start) begin
      data_kind_q <= jobs.job.kind;
      data_words_q <= jobs.job.words;
      data_block_q <= jobs.job.block;
      data_entry_q <= jobs.job.entry;
      data_line_index_q <= jobs.job.line_index;
      data_payload_q <= jobs.job.payload;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_ptr_q   <= '0;
      data_stage_q <= '0;
    end else begin
      if (fill_start) begin
        fill_ptr_q <= fill_ptr_q + 1'b1;
      end
      data_stage_q.valid <= fill_start;
      data_stage_q.slot <= fill_ptr_q[OUT_SLOT_W-1:0];
      data_stage_q.kind <= jobs.job.kind;
      data_stage_q.compound <= jobs.job.compound && jobs.job.kind != JOB_DESC;
      data_stage_q.iq <= jobs.job.iq;
      data_stage_q.line <= jobs.job.line;
    end
  end

  // slot data, zero past the end of a partial block
  logic [BLOCK_BITS-1:0] store_data;

  always_comb begin
    case (data_kind_q)
      JOB_HEADER:
      store_data = BLOCK_BITS'(header_block(header_fields_t'(data_payload_q[HEADER_FIELDS_W-1:0])));
      JOB_DESC: store_data = BLOCK_BITS'(desc_block(desc_fields_t'(data_payload_q[DESC_FIELDS_W-1:0])));
      default: begin
        for (int i = 0; i < BLOCK_WORDS; i++) begin
          if ((WORD_INDEX_W + 1)'(i) < data_words_q) begin
            store_data[i*WORD_W+:WORD_W] = jobs.gather_data[i*WORD_W+:WORD_W];
          end else begin
            store_data[i*WORD_W+:WORD_W] = '0;
          end
        end
      end
    endcase
  end

  // read issue in slot order
  out_slot_t pass_slot;
  logic [BLOCK_ADDR_W-1:0] pass_addr;
  logic pass_pending;
  logic pass_blocked;
  logic read_issue;
  logic pass_skip;
  logic ar_valid_q;
  logic [AXI_ADDR_W-1:0] ar_addr_q;
  logic [COUNT_W-1:0] reads_out_q;
  out_slot_t read_slot_q[MAX_READS];
  logic [READ_PTR_W-1:0] read_push_q;
  logic [READ_PTR_W-1:0] read_pop_q;

  assign pass_slot = pass_ptr_q[OUT_SLOT_W-1:0];
  assign pass_addr = slot_addr_q[pass_slot];
  assign pass_pending = pass_ptr_q != commit_ptr_q;
  assign read_issue = pass_pending && slot_compound_q[pass_slot] && !pass_blocked &&
      (!ar_valid_q || axi.arready) && reads_out_q < COUNT_W'(MAX_READS);
  assign pass_skip = pass_pending && !slot_compound_q[pass_slot];

  always_ff @(posedge clk) begin
    if (read_issue) begin
      ar_addr_q <= {pass_addr, BLOCK_SHIFT'(0)};
      read_slot_q[read_push_q] <= pass_slot;
    end
  end

  // block address and the hazard of the read pass
  fill_meta_t commit_q;
  logic [BLOCK_ADDR_W-1:0] commit_addr_q;

  hbf_out_guard u_guard (
      .clk            (clk),
      .rst_n          (rst_n),
      .fb_base        (fb_base),
      .fb_slot_stride (fb_slot_stride),
      .fb_line_stride (fb_line_stride),
      .desc_base      (desc_base),
      .data_stage     (data_stage_q),
      .data_kind      (data_kind_q),
      .data_block     (data_block_q),
      .data_entry     (data_entry_q),
      .data_line_index(data_line_index_q),
      .slot_addr      (slot_addr_q),
      .b_ptr          (b_ptr_q),
      .pass_ptr       (pass_ptr_q),
      .pass_addr      (pass_addr),
      .commit         (commit_q),
      .commit_addr    (commit_addr_q),
      .pass_blocked   (pass_blocked)
  );

  // read data
  out_slot_t r_slot;
  logic r_fire;
  logic r_done;
  logic r_error;
  logic r_ready_q;
  logic [BEAT_W-1:0] r_beat_q;
  logic r_error_q;
  logic [MAX_LINES-1:0] line_error_q;
  logic read_error_q;

  assign r_slot  = read_slot_q[read_pop_q];
  assign r_fire  = axi.rvalid && axi.rready;
  assign r_done  = r_fire && axi.rlast;
  assign r_error = r_error_q || axi.rresp[1];

  // write issue in slot order, a descriptor after every earlier response
  out_slot_t aw_slot;
  logic write_issue;
  logic aw_valid_q;
  logic [AXI_ADDR_W-1:0] aw_addr_q;
  logic [COUNT_W-1:0] writes_out_q;
  logic frame_error_q;

  assign aw_slot = aw_ptr_q[OUT_SLOT_W-1:0];
  assign write_issue = aw_ptr_q != pass_ptr_q &&
      (!slot_compound_q[aw_slot] || slot_read_done_q[aw_slot]) &&
      (slot_kind_q[aw_slot] != JOB_DESC || b_ptr_q == aw_ptr_q) &&
      (!aw_valid_q || axi.awready) && writes_out_q < COUNT_W'(MAX_WRITES);

  always_ff @(posedge clk) begin
    if (write_issue) begin
      aw_addr_q <= {slot_addr_q[aw_slot], BLOCK_SHIFT'(0)};
    end
  end

  // write responses
  out_slot_t b_slot;
  logic b_fire;
  logic b_ready_q;
  logic write_error_q;
  logic desc_written_q;

  assign b_slot = b_ptr_q[OUT_SLOT_W-1:0];
  assign b_fire = axi.bvalid && axi.bready;
  assign jobs.desc_done = b_fire && slot_kind_q[b_slot] == JOB_DESC;

  // write data merged with the old block
  out_slot_t w_slot;
  logic [BEAT_W-1:0] w_beat_q;
  logic w_issue;
  logic w_stage_q;
  logic [BEAT_W-1:0] w_stage_beat_q;
  job_kind_e w_stage_kind_q;
  logic w_stage_compound_q;
  logic w_stage_iq_q;
  logic w_stage_zero_q;
  logic w_stage_flag_q;
  logic w_stage_write_error_q;
  logic [AXI_DATA_W-1:0] new_data;
  logic [AXI_DATA_W-1:0] old_data;
  logic [AXI_DATA_W-1:0] merged;
  logic [AXI_DATA_W-1:0] w_data_q[W_DEPTH];
  logic [W_DEPTH-1:0] w_last_q;
  logic [W_PTR_W-1:0] w_push_q;
  logic [W_PTR_W-1:0] w_pop_q;
  logic [W_PTR_W:0] w_count_q;
  logic w_fire;

  assign w_slot = w_ptr_q[OUT_SLOT_W-1:0];
  assign w_issue = w_ptr_q != aw_ptr_q &&
      (w_count_q + (W_PTR_W + 1)'(w_stage_q)) < (W_PTR_W + 1)'(W_DEPTH);
  assign w_fire = axi.wvalid && axi.wready;

  logic [BLOCK_BITS-1:0] new_block;

  hbf_ram_1r1w #(
      .WORDS(OUT_SLOTS),
      .WIDTH(BLOCK_BITS)
  ) u_new_ram (
      .clk  (clk),
      .re   (w_issue),
      .raddr(w_slot),
      .rdata(new_block),
      .we   (data_stage_q.valid),
      .waddr(data_stage_q.slot),
      .wdata(store_data)
  );

  assign new_data = new_block[w_stage_beat_q*AXI_DATA_W+:AXI_DATA_W];

  hbf_ram_1r1w #(
      .WORDS(SLOT_ROWS),
      .WIDTH(AXI_DATA_W)
  ) u_old_ram (
      .clk  (clk),
      .re   (w_issue),
      .raddr({w_slot, w_beat_q}),
      .rdata(old_data),
      .we   (r_fire),
      .waddr({r_slot, r_beat_q}),
      .wdata(axi.rdata)
  );

  always_ff @(posedge clk) begin
    if (w_issue) begin
      w_stage_beat_q <= w_beat_q;
      w_stage_kind_q <= slot_kind_q[w_slot];
      w_stage_compound_q <= slot_compound_q[w_slot];
      w_stage_iq_q <= slot_iq_q[w_slot];
      w_stage_zero_q <= slot_read_error_q[w_slot];
      w_stage_flag_q <= slot_read_error_q[w_slot] || slot_line_error_q[w_slot];
      w_stage_write_error_q <= slot_write_error_q[w_slot];
    end
  end

  // merge rules of the block kinds
  logic [AXI_DATA_W-1:0] old_word_data;

  always_comb begin
    old_word_data = (w_stage_compound_q && !w_stage_zero_q) ? old_data : '0;
    merged = new_data;
    case (w_stage_kind_q)
      JOB_DATA: begin
        if (w_stage_compound_q) begin
          for (int i = 0; i < WORDS_PER_BEAT; i++) begin
            merged[i*WORD_W+:WORD_W] = w_stage_iq_q ?
                add_iq(old_word_data[i*WORD_W+:WORD_W], new_data[i*WORD_W+:WORD_W]) :
                add_rf(old_word_data[i*WORD_W+:WORD_W], new_data[i*WORD_W+:WORD_W]);
          end
        end
      end
      JOB_HEADER: begin
        if (w_stage_compound_q && w_stage_beat_q == '0) begin
          merged = merge_header(old_word_data, new_data, w_stage_flag_q);
        end
      end
      JOB_DESC: begin
        if (w_stage_beat_q == '0) begin
          merged = mark_write_error(new_data, w_stage_write_error_q);
        end
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (w_stage_q) begin
      w_data_q[w_push_q] <= merged;
      w_last_q[w_push_q] <= w_stage_beat_q == LAST_BEAT;
    end
  end

  // wvalid takes rst_n as the other valids and readies do (AXI4 master below)
  assign axi.wvalid = rst_n && w_count_q != '0;
  assign axi.wdata  = w_data_q[w_pop_q];
  assign axi.wlast  = w_last_q[w_pop_q];
  assign axi.wstrb  = '1;

  // slot release to contexts
  ctx_t release_ctx_q[RELEASE_DEPTH];
  slot_ptr_t release_mark_q[RELEASE_DEPTH];
  logic [RELEASE_PTR_W-1:0] release_push_q;
  logic [RELEASE_PTR_W-1:0] release_pop_q;
  logic [RELEASE_PTR_W:0] release_count_q;
  logic release_fire;
  logic release_valid_q;
  ctx_t release_out_q;
  slot_ptr_t release_distance;

  assign release_room = release_count_q < (RELEASE_PTR_W + 1)'(RELEASE_DEPTH);
  assign release_distance = b_ptr_q - release_mark_q[release_pop_q];
  assign release_fire = release_count_q != '0 && !release_distance[PTR_W-1];

  always_ff @(posedge clk) begin
    if (release_push) begin
      release_ctx_q[release_push_q]  <= jobs.job.ctx;
      release_mark_q[release_push_q] <= fill_ptr_q;
    end
    if (release_fire) begin
      release_out_q <= release_ctx_q[release_pop_q];
    end
  end

  // pointers, counters and slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_ptr_q <= '0;
      pass_ptr_q <= '0;
      aw_ptr_q <= '0;
      w_ptr_q <= '0;
      b_ptr_q <= '0;
      slot_compound_q <= '0;
      slot_iq_q <= '0;
      slot_read_done_q <= '0;
      slot_read_error_q <= '0;
      slot_line_error_q <= '0;
      slot_write_error_q <= '0;
      for (int i = 0; i < OUT_SLOTS; i++) begin
        slot_kind_q[i] <= JOB_DATA;
        slot_line_q[i] <= '0;
      end
      ar_valid_q <= 1'b0;
      aw_valid_q <= 1'b0;
      reads_out_q <= '0;
      writes_out_q <= '0;
      read_push_q <= '0;
      read_pop_q <= '0;
      r_ready_q <= 1'b0;
      b_ready_q <= 1'b0;
      r_beat_q <= '0;
      r_error_q <= 1'b0;
      line_error_q <= '0;
      read_error_q <= 1'b0;
      write_error_q <= 1'b0;
      desc_written_q <= 1'b0;
      frame_error_q <= 1'b0;
      w_beat_q <= '0;
      w_stage_q <= 1'b0;
      w_push_q <= '0;
      w_pop_q <= '0;
      w_count_q <= '0;
      release_push_q <= '0;
      release_pop_q <= '0;
      release_count_q <= '0;
      release_valid_q <= 1'b0;
    end else begin
      r_ready_q <= 1'b1;
      b_ready_q <= 1'b1;
      read_error_q <= 1'b0;
      write_error_q <= 1'b0;
      desc_written_q <= 1'b0;
      release_valid_q <= 1'b0;

      // commit
      if (commit_q.valid) begin
        slot_kind_q[commit_q.slot] <= commit_q.kind;
        slot_compound_q[commit_q.slot] <= commit_q.compound;
        slot_iq_q[commit_q.slot] <= commit_q.iq;
        slot_line_q[commit_q.slot] <= commit_q.line;
        slot_addr_q[commit_q.slot] <= commit_addr_q;
        slot_read_done_q[commit_q.slot] <= 1'b0;
        slot_read_error_q[commit_q.slot] <= 1'b0;
        slot_line_error_q[commit_q.slot] <= 1'b0;
        slot_write_error_q[commit_q.slot] <= 1'b0;
        commit_ptr_q <= commit_ptr_q + 1'b1;
      end

      // read address
      if (read_issue) begin
        ar_valid_q  <= 1'b1;
        read_push_q <= read_push_q + 1'b1;
      end else if (axi.arready) begin
        ar_valid_q <= 1'b0;
      end
      if (read_issue || pass_skip) begin
        pass_ptr_q <= pass_ptr_q + 1'b1;
      end
      reads_out_q <= reads_out_q + COUNT_W'(read_issue) - COUNT_W'(r_done);

      // a failed read of a sample block flags the header of its line
      if (r_fire) begin
        r_beat_q  <= r_beat_q + 1'b1;
        r_error_q <= r_error;
      end
      if (r_done) begin
        r_beat_q <= '0;
        r_error_q <= 1'b0;
        read_pop_q <= read_pop_q + 1'b1;
        read_error_q <= r_error;
        slot_read_done_q[r_slot] <= 1'b1;
        slot_read_error_q[r_slot] <= r_error;
        if (slot_kind_q[r_slot] == JOB_HEADER) begin
          slot_line_error_q[r_slot] <= line_error_q[slot_line_q[r_slot]];
          line_error_q[slot_line_q[r_slot]] <= 1'b0;
        end else if (r_error) begin
          line_error_q[slot_line_q[r_slot]] <= 1'b1;
        end
      end

      // write address
      if (write_issue) begin
        aw_valid_q <= 1'b1;
        aw_ptr_q   <= aw_ptr_q + 1'b1;
        if (slot_kind_q[aw_slot] == JOB_DESC) begin
          slot_write_error_q[aw_slot] <= frame_error_q;
          frame_error_q <= 1'b0;
        end
      end else if (axi.awready) begin
        aw_valid_q <= 1'b0;
      end
      writes_out_q <= writes_out_q + COUNT_W'(write_issue) - COUNT_W'(b_fire);

      // write data
      w_stage_q <= w_issue;
      if (w_issue) begin
        w_beat_q <= w_beat_q + 1'b1;
        if (w_beat_q == LAST_BEAT) begin
          w_ptr_q <= w_ptr_q + 1'b1;
        end
      end
      if (w_stage_q) begin
        w_push_q <= w_push_q + 1'b1;
      end
      if (w_fire) begin
        w_pop_q <= w_pop_q + 1'b1;
      end
      w_count_q <= w_count_q + (W_PTR_W + 1)'(w_stage_q) - (W_PTR_W + 1)'(w_fire);

      // write response
      if (b_fire) begin
        b_ptr_q <= b_ptr_q + 1'b1;
        write_error_q <= axi.bresp[1];
        desc_written_q <= slot_kind_q[b_slot] == JOB_DESC;
        if (axi.bresp[1] && slot_kind_q[b_slot] != JOB_DESC) begin
          frame_error_q <= 1'b1;
        end
      end

      // context release
      if (release_push) begin
        release_push_q <= release_push_q + 1'b1;
      end
      if (release_fire) begin
        release_pop_q   <= release_pop_q + 1'b1;
        release_valid_q <= 1'b1;
      end
      release_count_q <= release_count_q + (RELEASE_PTR_W + 1)'(release_push) -
          (RELEASE_PTR_W + 1)'(release_fire);
    end
  end

  // AXI4 master. Every valid and ready also takes rst_n itself, because the
  // registers behind them keep their values from before the reset until the
  // first edge that samples rst_n low, and no transfer may pass at that edge.
  assign axi.arid = '0;
  assign axi.araddr = ar_addr_q;
  assign axi.arlen = AXI_LEN;
  assign axi.arsize = AXI_SIZE;
  assign axi.arburst = AXI_INCR;
  assign axi.arcache = AXI_CACHE;
  assign axi.arprot = AXI_PROT;
  assign axi.arvalid = rst_n && ar_valid_q;
  assign axi.rready = rst_n && r_ready_q;
  assign axi.awid = '0;
  assign axi.awaddr = aw_addr_q;
  assign axi.awlen = AXI_LEN;
  assign axi.awsize = AXI_SIZE;
  assign axi.awburst = AXI_INCR;
  assign axi.awcache = AXI_CACHE;
  assign axi.awprot = AXI_PROT;
  assign axi.awvalid = rst_n && aw_valid_q;
  assign axi.bready = rst_n && b_ready_q;

  // status
  assign release_valid = release_valid_q;
  assign release_ctx = release_out_q;
  assign read_error = read_error_q;
  assign write_error = write_error_q;
  assign desc_written = desc_written_q;

endmodule
