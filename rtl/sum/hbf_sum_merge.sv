module hbf_sum_merge
  import hbf_pkg::*;
  import hbf_sum_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hbf_ctl_if.sum ctl,

    input logic [ENGINES-1:0] head_valid,
    input sum_entry_t [ENGINES-1:0] head,
    output logic [ENGINES-1:0] pop,

    hbf_strm_if.source strm
);

  typedef enum logic [1:0] {
    MERGE_WAIT,
    MERGE_RUN,
    MERGE_LINE_END,
    MERGE_EVENT_END
  } merge_state_e;

  function automatic line_t first_set(input logic [MAX_LINES-1:0] bits);
    line_t index;
    index = '0;
    for (int i = MAX_LINES - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = line_t'(i);
      end
    end
    return index;
  endfunction

  merge_state_e state_q;
  merge_state_e state_next;
  ctx_t ctx_q;
  ctx_t ctx_next;
  depth_t depth_q;
  depth_t depth_next;
  line_t line_q;
  line_t line_next;
  logic [MAX_LINES-1:0] running_q;
  logic [MAX_LINES-1:0] running_next;
  line_flags_t [MAX_LINES-1:0] line_flags_q;
  logic out_valid_q;
  strm_t out_q;

  // current line's engine and slot
  logic [ENGINE_W-1:0] engine_sel;
  logic [SLOT_W-1:0] slot_sel;
  sum_entry_t entry;
  logic head_match;

  assign engine_sel = ENGINE_W'(line_q & line_t'(ENGINES - 1));
  assign slot_sel = SLOT_W'(line_q >> ENGINE_SHIFT);
  assign entry = head[engine_sel];

  // a head that does not match is held, and the checker flags it
  assign head_match = head_valid[engine_sel] && (entry.ctx == ctx_q) && (entry.slot == slot_sel)
      && (entry.depth == depth_q);

  // event lines and flags
  logic out_free;
  logic open;
  logic [MAX_LINES-1:0] event_mask;
  line_flags_t invalid_flag;
  logic [MAX_LINES-1:0] above_mask;

  // a context stays allocated and triggered until hbf_out releases it, which can be after the merge
  // has come round to it again behind empty events, so an event already streamed is marked served
  logic [CONTEXTS-1:0] served_q;

  assign open = ctl.ctx_allocated[ctx_q] && !served_q[ctx_q]
      && (ctl.ctx_run[ctx_q].triggered || ctl.ctx_run[ctx_q].skipped);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      served_q <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (!ctl.ctx_allocated[c]) begin
          served_q[c] <= 1'b0;
        end else if ((state_q == MERGE_EVENT_END) && out_free && (ctx_q == ctx_t'(c))) begin
          served_q[c] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    invalid_flag = '0;
    invalid_flag.invalid = ctl.ctx_run[ctx_q].invalid;
    for (int i = 0; i < MAX_LINES; i++) begin
      event_mask[i] = !ctl.ctx_run[ctx_q].skipped && (7'(i) < 7'(ctl.ctx_cfg[ctx_q].lines));
      above_mask[i] = (line_t'(i) > line_q);
    end
  end

  logic emit;
  strm_t word;
  logic advance;
  logic [MAX_LINES-1:0] running_after;
  logic flags_clear;
  logic flags_merge;

  assign out_free = !out_valid_q || strm.ready;

  always_comb begin
    state_next = state_q;
    ctx_next = ctx_q;
    depth_next = depth_q;
    line_next = line_q;
    running_next = running_q;
    running_after = running_q;
    pop = '0;
    emit = 1'b0;
    word = '0;
    word.ctx = ctx_q;
    advance = 1'b0;
    flags_clear = 1'b0;
    flags_merge = 1'b0;

    unique case (state_q)
      MERGE_WAIT: begin
        if (open && out_free) begin
          emit = 1'b1;
          word.kind = STRM_EVENT_START;
          flags_clear = 1'b1;
          running_next = event_mask;
          depth_next = '0;
          line_next = first_set(event_mask);
          state_next = (event_mask == '0) ? MERGE_EVENT_END : MERGE_RUN;
        end
      end

      MERGE_RUN: begin
        if (head_match && out_free) begin
          pop[engine_sel] = 1'b1;
          emit = 1'b1;
          word.line = line_q;
          word.depth = depth_q;
          if (entry.tag_only) begin
            word.kind = STRM_LINE_END;
            word.flags = line_flags_q[line_q] | entry.flags | invalid_flag;
            running_after[line_q] = 1'b0;
            advance = 1'b1;
          end else begin
            word.kind   = STRM_SAMPLE;
            word.flags  = entry.flags;
            word.data   = WORD_W'(entry.rf);
            flags_merge = 1'b1;
            if (entry.line_end) begin
              state_next = MERGE_LINE_END;
            end else begin
              advance = 1'b1;
            end
          end
        end
      end

      MERGE_LINE_END: begin
        if (out_free) begin
          emit = 1'b1;
          word.kind = STRM_LINE_END;
          word.line = line_q;
          word.depth = depth_q + 1'b1;
          word.flags = line_flags_q[line_q] | invalid_flag;
          running_after[line_q] = 1'b0;
          advance = 1'b1;
          state_next = MERGE_RUN;
        end
      end

      MERGE_EVENT_END: begin
        if (out_free) begin
          emit = 1'b1;
          word.kind = STRM_EVENT_END;
          ctx_next = ctx_q + 1'b1;
          state_next = MERGE_WAIT;
        end
      end

      default: state_next = MERGE_WAIT;
    endcase

    // next running line, wrapping to the next depth
    if (advance) begin
      running_next = running_after;
      if ((running_after & above_mask) != '0) begin
        line_next = first_set(running_after & above_mask);
      end else if (running_after != '0) begin
        line_next  = first_set(running_after);
        depth_next = depth_q + 1'b1;
      end else begin
        state_next = MERGE_EVENT_END;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= MERGE_WAIT;
      ctx_q <= '0;
      depth_q <= '0;
      line_q <= '0;
      running_q <= '0;
      line_flags_q <= '0;
      out_valid_q <= 1'b0;
      out_q <= '0;
    end else begin
      state_q <= state_next;
      ctx_q <= ctx_next;
      depth_q <= depth_next;
      line_q <= line_next;
      running_q <= running_next;
      if (flags_clear) begin
        line_flags_q <= '0;
      end else if (flags_merge) begin
        line_flags_q[line_q] <= line_flags_q[line_q] | entry.flags;
      end
      if (out_free) begin
        out_valid_q <= emit;
        out_q <= word;
      end
    end
  end

  assign strm.valid = out_valid_q;
  assign strm.data  = out_q;

endmodule
