module hbf_strm_chk
  import hbf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic ready,
    input strm_t data,
    input event_cfg_t ctx_cfg[CONTEXTS],
    input ctx_run_t ctx_run[CONTEXTS]
);

  logic fire;
  logic in_event_q;
  ctx_t ctx_q;
  depth_t next_depth_q[MAX_LINES];
  logic [MAX_LINES-1:0] ended_q;
  logic [MAX_LINES-1:0] event_lines;
  logic sample_seen_q;
  depth_t last_depth_q;
  line_t last_line_q;

  assign fire = valid && ready;

  always_comb begin
    for (int l = 0; l < MAX_LINES; l++) begin
      event_lines[l] = !ctx_run[ctx_q].skipped && (7'(l) < 7'(ctx_cfg[ctx_q].lines));
    end
  end

  // expected position of the stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_event_q <= 1'b0;
      ctx_q <= '0;
      ended_q <= '0;
      sample_seen_q <= 1'b0;
      last_depth_q <= '0;
      last_line_q <= '0;
      for (int l = 0; l < MAX_LINES; l++) begin
        next_depth_q[l] <= '0;
      end
    end else if (fire) begin
      unique case (data.kind)
        STRM_EVENT_START: begin
          in_event_q <= 1'b1;
          ended_q <= '0;
          sample_seen_q <= 1'b0;
          for (int l = 0; l < MAX_LINES; l++) begin
            next_depth_q[l] <= '0;
          end
        end
        STRM_SAMPLE: begin
          next_depth_q[data.line] <= data.depth + 1'b1;
          sample_seen_q <= 1'b1;
          last_depth_q <= data.depth;
          last_line_q <= data.line;
        end
        STRM_LINE_END: begin
          ended_q[data.line] <= 1'b1;
        end
        STRM_EVENT_END: begin
          in_event_q <= 1'b0;
          ctx_q <= ctx_q + 1'b1;
        end
        default: ;
      endcase
    end
  end

  logic start_ok;
  logic sample_ok;
  logic order_ok;
  logic line_end_ok;
  logic end_ok;

  assign start_ok = !in_event_q && (data.ctx == ctx_q);
  assign sample_ok = in_event_q && (data.ctx == ctx_q) && event_lines[data.line] && !ended_q[data.line]
      && (data.depth == next_depth_q[data.line]);
  assign order_ok = !sample_seen_q || (data.depth > last_depth_q)
      || ((data.depth == last_depth_q) && (data.line > last_line_q));
  assign line_end_ok = in_event_q && (data.ctx == ctx_q) && event_lines[data.line] && !ended_q[data.line]
      && (data.depth == next_depth_q[data.line]);
  assign end_ok = in_event_q && (data.ctx == ctx_q) && (ended_q == event_lines);

  // handshake
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(data));

  // every line and depth once, in depth-then-line order
  assert property (@(posedge clk) disable iff (!rst_n) fire && (data.kind == STRM_EVENT_START) |-> start_ok);
  assert property (@(posedge clk) disable iff (!rst_n) fire && (data.kind == STRM_SAMPLE) |-> sample_ok);
  assert property (@(posedge clk) disable iff (!rst_n) fire && (data.kind == STRM_SAMPLE) |-> order_ok);
  assert property (@(posedge clk) disable iff (!rst_n) fire && (data.kind == STRM_LINE_END) |-> line_end_ok);
  assert property (@(posedge clk) disable iff (!rst_n) fire && (data.kind == STRM_EVENT_END) |-> end_ok);

endmodule
