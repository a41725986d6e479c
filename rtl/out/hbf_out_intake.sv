module hbf_out_intake
  import hbf_pkg::*;
  import hbf_out_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [5:0] fb_slots,
    input logic [5:0] desc_read_index,
    input event_cfg_t ctx_cfg[CONTEXTS],
    input ctx_run_t ctx_run[CONTEXTS],
    output logic frame_dropped,
    output logic [5:0] desc_write_index,
    hbf_strm_if.sink strm,
    hbf_out_job_if.intake jobs
);

  localparam int unsigned IN_DEPTH = 2;
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned JOB_PTR_W = $clog2(JOB_DEPTH);
  localparam logic [WORD_INDEX_W-1:0] LAST_WORD = '1;

  // input buffer
  logic live_q;
  logic [1:0] in_count_q;
  logic in_push;
  logic in_pop;
  strm_t word;
  logic word_valid;

  assign strm.ready = live_q && (in_count_q < 2'(IN_DEPTH));
  assign in_push = strm.valid && strm.ready;
  assign word_valid = in_count_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  hbf_fifo #(
      .DEPTH(IN_DEPTH),
      .WIDTH($bits(strm_t))
  ) u_in_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (in_push),
      .push_data(strm.data),
      .pop      (in_pop),
      .count    (in_count_q),
      .head     (word)
  );

  // job queue
  logic [JOB_PTR_W:0] job_count_q;
  logic job_room;
  logic job_push;
  logic job_pop;
  job_t job_new;

  assign job_room = job_count_q < (JOB_PTR_W + 1)'(JOB_DEPTH);
  assign job_pop = jobs.valid && jobs.ready;
  assign jobs.valid = job_count_q != '0;

  hbf_fifo #(
      .DEPTH(JOB_DEPTH),
      .WIDTH($bits(job_t))
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (job_push),
      .push_data(job_new),
      .pop      (job_pop),
      .count    (job_count_q),
      .head     (jobs.job)
  );

  // event and frame state
  logic event_accept_q;
  logic event_compound_q;
  logic event_iq_q;
  logic event_frame_last_q;
  logic [9:0] event_line_base_q;
  logic [4:0] event_angle_q;
  logic [5:0] event_angles_q;
  logic [15:0] event_trigger_q;
  logic [5:0] event_seq_q;
  logic frame_open_q;
  logic [31:0] frame_number_q;
  logic [31:0] frame_current_q;
  entry_t frame_entry_q;
  logic [7:0] frame_events_q;
  line_index_t frame_span_q;
  logic frame_incomplete_q;
  logic [15:0] frame_invalid_q;
  logic [15:0] frame_first_trigger_q;
  logic [5:0] frame_first_seq_q;
  logic [15:0] frame_last_trigger_q;
  logic [5:0] frame_last_seq_q;
  entry_t write_index_q;
  entry_t reserved_q;
  logic dropped_q;
  logic phase_q;
  logic [MAX_LINES-1:0] pending_q[2];

  logic cfg_frame_first;
  logic cfg_frame_last;
  logic cfg_out_iq;
  logic [4:0] cfg_angle;
  logic [5:0] cfg_angles;
  logic [9:0] cfg_line_base;
  logic run_skipped;
  logic [15:0] run_trigger;
  logic [5:0] run_seq;
  logic word_half;
  logic [WORD_INDEX_W-1:0] word_index;
  block_t word_block;
  line_index_t word_line_index;

  assign cfg_frame_first = ctx_cfg[word.ctx].frame_first;
  assign cfg_frame_last = ctx_cfg[word.ctx].frame_last;
  assign cfg_out_iq = ctx_cfg[word.ctx].out_iq;
  assign cfg_angle = ctx_cfg[word.ctx].angle;
  assign cfg_angles = ctx_cfg[word.ctx].angles;
  assign cfg_line_base = ctx_cfg[word.ctx].line_base;
  assign run_skipped = ctx_run[word.ctx].skipped;
  assign run_trigger = ctx_run[word.ctx].trigger_count;
  assign run_seq = ctx_run[word.ctx].seq_index;
  assign word_half = word.depth[WORD_INDEX_W];
  assign word_index = word.depth[WORD_INDEX_W-1:0];
  assign word_block = word.depth[DEPTH_W-1:WORD_INDEX_W];
  assign word_line_index = line_index_t'(event_line_base_q) + line_index_t'(word.line);

  // descriptor ring occupancy
  logic [ENTRY_W:0] ring_size;
  logic [ENTRY_W:0] owned_diff;
  logic [ENTRY_W:0] owned;
  logic [ENTRY_W+1:0] in_use;
  logic [ENTRY_W:0] next_entry_sum;
  entry_t next_entry;
  logic has_free;

  assign ring_size = {1'b0, fb_slots};
  assign owned_diff = {1'b0, write_index_q} - {1'b0, desc_read_index};
  assign owned = owned_diff[ENTRY_W] ? owned_diff + ring_size : owned_diff;
  assign in_use = {1'b0, owned} + {2'b00, reserved_q} + 1'b1;
  assign has_free = in_use < {1'b0, ring_size};
  assign next_entry_sum = {1'b0, write_index_q} + {1'b0, reserved_q};
  assign next_entry = entry_t'((next_entry_sum >= ring_size) ? next_entry_sum - ring_size :
                                                               next_entry_sum);

  // job payloads
  header_fields_t header;
  desc_fields_t desc;
  logic desc_incomplete;

  always_comb begin
    header.line = word_line_index;
    header.frame = frame_current_q[15:0];
    header.samples = word.depth;
    header.iq = event_iq_q;
    header.angles = event_angles_q;
    header.flags = word.flags;
    header.trigger = event_trigger_q;
    header.seq_index = event_seq_q;
    header.angle = event_angle_q;
  end

  always_comb begin
    desc.frame = frame_current_q;
    desc.slot = frame_entry_q;
    desc.events = frame_events_q;
    desc.line_span = frame_span_q;
    desc.incomplete = desc_incomplete;
    desc.invalid_count = frame_invalid_q;
    desc.first_trigger = frame_first_trigger_q;
    desc.first_seq_index = frame_first_seq_q;
    desc.last_trigger = frame_last_trigger_q;
    desc.last_seq_index = frame_last_seq_q;
  end

  // word decode
  logic gather_write;
  logic pending_set;
  logic phase_next;
  logic event_start;
  logic line_done;
  logic frame_close;

  always_comb begin
    in_pop = 1'b0;
    job_push = 1'b0;
    gather_write = 1'b0;
    pending_set = 1'b0;
    phase_next = phase_q;
    event_start = 1'b0;
    line_done = 1'b0;
    frame_close = 1'b0;
    desc_incomplete = frame_incomplete_q;

    job_new = '0;
    job_new.compound = event_compound_q;
    job_new.iq = event_iq_q;
    job_new.line = word.line;
    job_new.half = word_half;
    job_new.words = {1'b0, word_index};
    job_new.block = word_block;
    job_new.entry = frame_entry_q;
    job_new.line_index = word_line_index;
    job_new.ctx = word.ctx;

    if (word_valid) begin
      case (word.kind)
        STRM_SAMPLE: begin
          if (!event_accept_q) begin
            in_pop = 1'b1;
          end else if (!pending_q[word_half][word.line] &&
                       (word_index != LAST_WORD || job_room)) begin
            in_pop = 1'b1;
            gather_write = 1'b1;
            if (word_index == LAST_WORD) begin
              job_push = 1'b1;
              pending_set = 1'b1;
              job_new.kind = JOB_DATA;
              job_new.words = (WORD_INDEX_W + 1)'(BLOCK_WORDS);
            end
          end
        end

        // a partial last block goes out ahead of the header
        STRM_LINE_END: begin
          if (!event_accept_q) begin
            in_pop = 1'b1;
          end else if (job_room) begin
            job_push = 1'b1;
            if (!phase_q && word_index != '0) begin
              job_new.kind = JOB_DATA;
              pending_set  = 1'b1;
              phase_next   = 1'b1;
            end else begin
              job_new.kind = JOB_HEADER;
              job_new.payload = PAYLOAD_W'(header);
              in_pop = 1'b1;
              line_done = 1'b1;
              phase_next = 1'b0;
            end
          end
        end

        // an open frame is closed, incomplete, by the next frame's first event
        STRM_EVENT_START: begin
          if (!(cfg_frame_first && frame_open_q)) begin
            in_pop = 1'b1;
            event_start = 1'b1;
          end else if (job_room) begin
            in_pop = 1'b1;
            event_start = 1'b1;
            job_push = 1'b1;
            desc_incomplete = 1'b1;
            job_new.kind = JOB_DESC;
            job_new.payload = PAYLOAD_W'(desc);
          end
        end

        // the release goes ahead of the descriptor so that it never waits for it
        STRM_EVENT_END: begin
          if (job_room) begin
            job_push = 1'b1;
            if (!phase_q) begin
              job_new.kind = JOB_RELEASE;
              if (event_frame_last_q && frame_open_q) begin
                phase_next = 1'b1;
              end else begin
                in_pop = 1'b1;
              end
            end else begin
              job_new.kind = JOB_DESC;
              job_new.payload = PAYLOAD_W'(desc);
              in_pop = 1'b1;
              frame_close = 1'b1;
              phase_next = 1'b0;
            end
          end
        end

        default: begin
        end
      endcase
    end
  end

  // gather buffer
  logic [GATHER_ADDR_W-1:0] gather_waddr;
  logic [BLOCK_WORDS-1:0][WORD_W-1:0] gather_rdata;

  assign gather_waddr = GATHER_ADDR_W'({word.line, word_half});
  assign jobs.gather_data = gather_rdata;

  for (genvar bank = 0; bank < BLOCK_WORDS; bank++) begin : g_gather
    hbf_ram_1r1w #(
        .WORDS(GATHER_WORDS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk  (clk),
        .re   (jobs.gather_read),
        .raddr(jobs.gather_addr),
        .rdata(gather_rdata[bank]),
        .we   (gather_write && word_index == bank),
        .waddr(gather_waddr),
        .wdata(word.data)
    );
  end

  // blocks waiting for the slot fill
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q[0] <= '0;
      pending_q[1] <= '0;
    end else begin
      if (jobs.free_valid) begin
        pending_q[jobs.free_half][jobs.free_line] <= 1'b0;
      end
      if (pending_set) begin
        pending_q[word_half][word.line] <= 1'b1;
      end
    end
  end

  // events, frames and the descriptor ring
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
      event_accept_q <= 1'b0;
      event_compound_q <= 1'b0;
      event_iq_q <= 1'b0;
      event_frame_last_q <= 1'b0;
      event_line_base_q <= '0;
      event_angle_q <= '0;
      event_angles_q <= '0;
      event_trigger_q <= '0;
      event_seq_q <= '0;
      frame_open_q <= 1'b0;
      frame_number_q <= '0;
      frame_current_q <= '0;
      frame_entry_q <= '0;
      frame_events_q <= '0;
      frame_span_q <= '0;
      frame_incomplete_q <= 1'b0;
      frame_invalid_q <= '0;
      frame_first_trigger_q <= '0;
      frame_first_seq_q <= '0;
      frame_last_trigger_q <= '0;
      frame_last_seq_q <= '0;
      write_index_q <= '0;
      reserved_q <= '0;
      dropped_q <= 1'b0;
    end else begin
      phase_q   <= phase_next;
      dropped_q <= 1'b0;

      if (event_start) begin
        event_compound_q <= cfg_angle != '0;
        event_iq_q <= cfg_out_iq;
        event_frame_last_q <= cfg_frame_last;
        event_line_base_q <= cfg_line_base;
        event_angle_q <= cfg_angle;
        event_angles_q <= cfg_angles;
        event_trigger_q <= run_trigger;
        event_seq_q <= run_seq;
        if (cfg_frame_first) begin
          frame_number_q  <= frame_number_q + 1'b1;
          frame_current_q <= frame_number_q;
          if (run_skipped || !has_free) begin
            frame_open_q <= 1'b0;
            event_accept_q <= 1'b0;
            dropped_q <= 1'b1;
          end else begin
            frame_open_q <= 1'b1;
            event_accept_q <= 1'b1;
            frame_entry_q <= next_entry;
            frame_events_q <= 8'd1;
            frame_span_q <= '0;
            frame_incomplete_q <= 1'b0;
            frame_invalid_q <= '0;
            frame_first_trigger_q <= run_trigger;
            frame_first_seq_q <= run_seq;
            frame_last_trigger_q <= run_trigger;
            frame_last_seq_q <= run_seq;
          end
        end else if (frame_open_q) begin
          event_accept_q <= !run_skipped;
          frame_events_q <= frame_events_q + 1'b1;
          frame_last_trigger_q <= run_trigger;
          frame_last_seq_q <= run_seq;
          if (run_skipped) begin
            frame_incomplete_q <= 1'b1;
          end
        end else begin
          event_accept_q <= 1'b0;
        end
      end

      if (line_done) begin
        if (word_line_index >= frame_span_q) begin
          frame_span_q <= word_line_index + 1'b1;
        end
        if (word.flags != '0) begin
          frame_invalid_q <= frame_invalid_q + 1'b1;
        end
      end

      if (frame_close) begin
        frame_open_q <= 1'b0;
      end

      reserved_q <= reserved_q + entry_t'(event_start && cfg_frame_first && !run_skipped &&
                                          has_free) - entry_t'(jobs.desc_done);
      if (jobs.desc_done) begin
        write_index_q <= ({1'b0, write_index_q} + 1'b1 == ring_size) ? '0 : write_index_q + 1'b1;
      end
    end
  end

  assign frame_dropped = dropped_q;
  assign desc_write_index = write_index_q;

endmodule
