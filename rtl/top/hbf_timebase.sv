module hbf_timebase (
    input logic clk,
    input logic rst_n,
    hbf_sched_if.timebase sched
);

  import hbf_pkg::*;

  localparam int unsigned LAST_CYCLE = SUPER_CYCLES - 1;
  localparam int unsigned WRITE_CYCLE = FRAME_CYCLES * FRAMES_PER_SUPER;
  localparam int unsigned RING_START = (SUPER_CYCLES - (RING_REQ_LAT % SUPER_CYCLES)) % SUPER_CYCLES;

  logic [CYCLE_W-1:0] issue_cycle;
  logic [CYCLE_W-1:0] ring_cycle;

  // super-frame counters, the ring one trailing by RING_REQ_LAT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_cycle <= '0;
      ring_cycle  <= CYCLE_W'(RING_START);
    end else begin
      issue_cycle <= (issue_cycle == CYCLE_W'(LAST_CYCLE)) ? '0 : issue_cycle + 1'b1;
      ring_cycle  <= (ring_cycle == CYCLE_W'(LAST_CYCLE)) ? '0 : ring_cycle + 1'b1;
    end
  end

  assign sched.issue_cycle = issue_cycle;
  assign sched.issue_read = (issue_cycle != CYCLE_W'(WRITE_CYCLE));
  assign sched.issue_k = issue_cycle[GROUP_W-1:0];
  assign sched.issue_frame_start = sched.issue_read && (sched.issue_k == '0);

  assign sched.ring_read = (ring_cycle != CYCLE_W'(WRITE_CYCLE));
  assign sched.ring_write = (ring_cycle == CYCLE_W'(WRITE_CYCLE));
  assign sched.ring_k = ring_cycle[GROUP_W-1:0];

endmodule
