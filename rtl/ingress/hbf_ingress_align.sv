module hbf_ingress_align
  import hbf_pkg::*;
  import hbf_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // fifo heads
    input  logic [PORTS-1:0] head_valid,
    input  logic [PORTS-1:0] head_mark,
    input  logic [PORTS-1:0] head_gap,
    input  logic [PORTS-1:0] core_run,
    input  logic [PORTS-1:0] wptr_moved,
    output logic [PORTS-1:0] head_pop,

    // configuration
    input logic   [         7:0] gather_cycles,
    input logic   [         7:0] loss_cycles,
    input logic   [         7:0] rejoin_cycles,
    input reach_t                reach_rows,
    input logic   [CHANNELS-1:0] chan_mask,
    input logic                  core_trigger,

    // rows
    input  logic                   batch_room,
    output logic                   row_valid,
    output logic [      PORTS-1:0] row_present,
    output logic [BLOCK_ROW_W-1:0] row_slot,

    // events
    output logic             start,
    output row_t             start_row,
    output logic [PORTS-1:0] start_missing,
    output logic [PORTS-1:0] start_realigned,
    output logic             data_end,
    output row_t             data_end_row,
    output logic [PORTS-1:0] port_lost,
    output logic [PORTS-1:0] admitted
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned FILL_W = $clog2(AFE_FIFO_DEPTH + 1);

  logic [PORTS-1:0] admitted_q;
  row_t row_next;
  logic [PORTS-1:0] port_unmasked;

  logic [PORTS-1:0] plain;
  logic [PORTS-1:0] marked;
  logic [PORTS-1:0] fresh;
  logic [PORTS-1:0] false_mark;
  logic [PORTS-1:0] timed_out;
  logic [PORTS-1:0] stood_still;
  logic [PORTS-1:0] lost_now;
  logic [PORTS-1:0] active;
  logic [PORTS-1:0] holding;
  logic [PORTS-1:0] stale;
  logic [PORTS-1:0] discard;
  logic [PORTS-1:0] joiners;

  logic window_open;
  logic [COUNT_W-1:0] window_left;
  logic [PORTS-1:0] window_admitted;
  logic [PORTS-1:0] window_discarded;
  logic open_now;
  logic in_window;
  logic [COUNT_W-1:0] left_now;
  logic close;
  logic [PORTS-1:0] admitted_at_open;
  logic [PORTS-1:0] discarded_so_far;

  logic fallback_armed;
  logic [FALLBACK_W-1:0] fallback_count;
  logic fallback_fire;

  logic row_pop;
  logic marked_pop;
  logic start_now;
  logic event_open;
  logic data_end_now;

  logic [PORTS-1:0][COUNT_W-1:0] idle_count;
  logic [PORTS-1:0][STALE_W-1:0] stale_count;

  reach_t event_rows;
  logic [REACH_W:0] rows_short;
  logic reach_met;
  logic reach_near;
  logic [PORTS-1:0][FILL_W-1:0] fill_seen;
  logic [PORTS-1:0][FILL_W-1:0] fill;
  logic [PORTS-1:0] rows_in_now;
  logic [PORTS-1:0] rows_in;

  for (genvar p = 0; p < PORTS; p++) begin : g_unmasked
    assign port_unmasked[p] = !(&chan_mask[p*LANES+:LANES]);
  end

  // rows of the newest event in for each port
  assign rows_short = {1'b0, reach_rows} - {1'b0, event_rows};
  assign reach_met  = rows_short[REACH_W] || (rows_short == '0);
  assign reach_near = !rows_short[REACH_W] && (rows_short <= (REACH_W + 1)'(AFE_FIFO_DEPTH));

  for (genvar p = 0; p < PORTS; p++) begin : g_reach
    assign fill[p] = (core_run[p] ? fill_seen[p] : '0) + FILL_W'(wptr_moved[p]);
    assign rows_in_now[p] = (reach_rows != REACH_NONE)
        && (reach_met || (reach_near && (fill[p] >= rows_short[FILL_W-1:0])));
  end

  // head classes and loss
  for (genvar p = 0; p < PORTS; p++) begin : g_timeout
    assign stood_still[p] = (rejoin_cycles != '0) && (idle_count[p] >= rejoin_cycles);
    assign timed_out[p] = rows_in[p] ? stood_still[p]
        : (loss_cycles != '0) && (idle_count[p] >= loss_cycles);
  end

  assign plain = head_valid & ~head_mark;

  // a clock that restarts while the trigger is high marks its first entry,
  // because the trigger flops still hold the level from before the stop. drop
  // such a mark until the port has delivered a plain entry.
  assign false_mark = head_valid & head_mark & ~admitted_q & ~fresh;
  assign marked = head_valid & head_mark & ~false_mark;

  assign lost_now = admitted_q & (~core_run | (head_valid & head_gap) | timed_out);
  assign active = admitted_q & ~lost_now;

  // gather window
  assign open_now = !window_open && ((|(active & marked)) || (!(|active) && (|(~admitted_q & marked))));
  assign in_window = window_open || open_now;
  assign left_now = window_open ? window_left : gather_cycles;
  assign close = in_window && (left_now == '0) && batch_room;
  assign joiners = marked & (active | ~admitted_q);
  assign admitted_at_open = window_open ? window_admitted : active;
  assign discarded_so_far = window_open ? window_discarded : '0;

  // fallback start
  assign fallback_fire = fallback_armed && (fallback_count >= FALLBACK_W'(FALLBACK_CYCLES)) && !in_window;

  // stale held marks
  assign holding = ~admitted_q & marked;

  for (genvar p = 0; p < PORTS; p++) begin : g_stale
    assign stale[p] = holding[p] && !in_window && (stale_count[p] == STALE_W'(STALE_ROWS));
  end

  // row pops and discards
  assign row_pop = !in_window && !fallback_fire && (|active) && (&(~active | plain)) && batch_room;
  assign marked_pop = close && (|joiners);
  assign discard = (~admitted_q & plain) | (in_window && !close ? (active & plain) : '0) | stale | false_mark;
  assign head_pop = (row_pop ? active : '0) | (close ? joiners : '0) | discard;

  assign row_valid = row_pop || marked_pop;
  assign row_present = row_pop ? active : joiners;
  assign row_slot = row_next[BLOCK_ROW_W-1:0];

  assign start_now = close || fallback_fire;
  assign data_end_now = event_open && !(|admitted_q);

  // admitted set and row count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admitted_q <= '0;
      row_next   <= '0;
    end else begin
      if (close) begin
        admitted_q <= joiners;
      end else if (fallback_fire) begin
        admitted_q <= '0;
      end else begin
        admitted_q <= active;
      end
      if (row_valid) begin
        row_next <= row_next + 1'b1;
      end
    end
  end

  // window state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_open <= 1'b0;
      window_left <= '0;
      window_admitted <= '0;
      window_discarded <= '0;
    end else if (close || !in_window) begin
      window_open <= 1'b0;
      window_left <= '0;
      window_admitted <= '0;
      window_discarded <= '0;
    end else begin
      window_open <= 1'b1;
      window_left <= (left_now == '0) ? '0 : left_now - 1'b1;
      window_admitted <= admitted_at_open;
      window_discarded <= discarded_so_far | (active & plain);
    end
  end

  // rows since the latest start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_rows <= '0;
    end else if (start_now) begin
      event_rows <= marked_pop ? reach_t'(1) : '0;
    end else if (row_pop && (event_rows != REACH_NONE)) begin
      event_rows <= event_rows + 1'b1;
    end
  end

  // fallback timer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fallback_armed <= 1'b0;
      fallback_count <= '0;
    end else if (core_trigger) begin
      fallback_armed <= 1'b1;
      fallback_count <= '0;
    end else if (start_now) begin
      fallback_armed <= 1'b0;
      fallback_count <= '0;
    end else if (fallback_armed && (fallback_count < FALLBACK_W'(FALLBACK_CYCLES))) begin
      fallback_count <= fallback_count + 1'b1;
    end
  end

  // per-port counters
  for (genvar p = 0; p < PORTS; p++) begin : g_count
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        idle_count[p]  <= '0;
        stale_count[p] <= '0;
        fresh[p]       <= 1'b0;
        fill_seen[p]   <= '0;
        rows_in[p]     <= 1'b0;
      end else begin
        if (!core_run[p] || (admitted_q[p] && timed_out[p]) || stood_still[p]) begin
          fresh[p] <= 1'b0;
        end else if (head_pop[p] && plain[p]) begin
          fresh[p] <= 1'b1;
        end

        // a joining port restarts its count, because the count of the
        // gather window would time out against the previous event
        if (wptr_moved[p] || !core_run[p] || (close && joiners[p])) begin
          idle_count[p] <= '0;
        end else if (idle_count[p] != '1) begin
          idle_count[p] <= idle_count[p] + 1'b1;
        end

        if (!holding[p] || in_window || stale[p]) begin
          stale_count[p] <= '0;
        end else if (row_pop) begin
          stale_count[p] <= stale_count[p] + 1'b1;
        end

        if (!core_run[p]) begin
          fill_seen[p] <= '0;
        end else begin
          fill_seen[p] <= fill[p] - FILL_W'(head_pop[p]);
        end
        rows_in[p] <= rows_in_now[p];
      end
    end
  end

  // event reports
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start <= 1'b0;
      start_row <= '0;
      start_missing <= '0;
      start_realigned <= '0;
      data_end <= 1'b0;
      data_end_row <= '0;
      port_lost <= '0;
      event_open <= 1'b0;
    end else begin
      start <= start_now;
      if (start_now) begin
        start_row <= row_next;
        start_missing <= close ? (~joiners & port_unmasked) : port_unmasked;
        start_realigned <= close ? (admitted_at_open & (discarded_so_far | ~joiners)) : active;
      end
      data_end <= data_end_now;
      if (data_end_now) begin
        data_end_row <= row_next;
      end
      port_lost <= lost_now;
      if (start_now) begin
        event_open <= 1'b1;
      end else if (data_end_now) begin
        event_open <= 1'b0;
      end
    end
  end

  assign admitted = admitted_q;

endmodule
