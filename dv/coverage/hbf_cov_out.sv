module hbf_cov_out
  import hbf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // frame starts
    input event_cfg_t ctx_cfg[CONTEXTS],
    input ctx_run_t ctx_run[CONTEXTS],

    // AXI4 master
    input logic arvalid,
    input logic arready,
    input logic rvalid,
    input logic rready,
    input logic rlast,
    input logic [1:0] rresp,
    input logic awvalid,
    input logic awready,
    input logic wvalid,
    input logic wready,
    input logic wlast,
    input logic bvalid,
    input logic bready,
    input logic [1:0] bresp
);

  localparam int unsigned QUEUE = 16;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned BEATS = 4;

  // The first clock edges sample registers that no reset has reached yet, so
  // the reset points are armed only after them.
  logic armed;

  initial begin
    armed = 1'b0;
    repeat (2) @(posedge clk);
    armed = 1'b1;
  end

  // bursts and beats outstanding at the port
  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic [COUNT_W-1:0] reads_open;
  logic [COUNT_W-1:0] writes_open;
  logic [COUNT_W-1:0] aw_without_data;
  logic [COUNT_W-1:0] b_due;
  logic [1:0] r_beat;
  logic [1:0] w_beat;

  assign ar_fire = arvalid && arready;
  assign r_fire = rvalid && rready;
  assign aw_fire = awvalid && awready;
  assign w_fire = wvalid && wready;
  assign b_fire = bvalid && bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open <= '0;
      writes_open <= '0;
      aw_without_data <= '0;
      b_due <= '0;
      r_beat <= '0;
      w_beat <= '0;
    end else begin
      reads_open <= reads_open + COUNT_W'(ar_fire) - COUNT_W'(r_fire && rlast);
      writes_open <= writes_open + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
      aw_without_data <= aw_without_data + COUNT_W'(aw_fire) - COUNT_W'(w_fire && wlast);
      b_due <= b_due + COUNT_W'(w_fire && wlast) - COUNT_W'(b_fire);
      if (r_fire) begin
        r_beat <= rlast ? '0 : r_beat + 1'b1;
      end
      if (w_fire) begin
        w_beat <= wlast ? '0 : w_beat + 1'b1;
      end
    end
  end

  // frame opens: a frame's first event is triggered
  logic [CONTEXTS-1:0] triggered_q;
  logic frame_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      triggered_q <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        triggered_q[c] <= ctx_run[c].triggered;
      end
    end
  end

  always_comb begin
    frame_open = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (ctx_run[c].triggered && !triggered_q[c] && ctx_cfg[c].frame_first) begin
        frame_open = 1'b1;
      end
    end
  end

  // burst states at a core reset
  logic aw_no_data_q;
  logic w_partial_q;
  logic b_due_q;
  logic ar_no_data_q;
  logic r_partial_q;

  always_ff @(posedge clk) begin
    aw_no_data_q <= rst_n && aw_without_data != '0 && w_beat == '0 && !w_fire;
    w_partial_q <= rst_n && w_beat != '0;
    b_due_q <= rst_n && b_due != '0 && !b_fire;
    ar_no_data_q <= rst_n && reads_open != '0 && r_beat == '0 && !r_fire;
    r_partial_q <= rst_n && r_beat != '0;
  end

  // errors and full queues
  c_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) r_fire && rresp[1]);
  c_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) b_fire && bresp[1]);
  c_reads_full :
  cover property (@(posedge clk) disable iff (!rst_n) reads_open == COUNT_W'(QUEUE));
  c_writes_full :
  cover property (@(posedge clk) disable iff (!rst_n) writes_open == COUNT_W'(QUEUE));
  c_reads_across_frame :
  cover property (@(posedge clk) disable iff (!rst_n) frame_open && reads_open != '0);

  // core reset in mid-burst
  c_reset_aw_no_data :
  cover property (@(posedge clk) armed && !rst_n && aw_no_data_q);
  c_reset_w_partial :
  cover property (@(posedge clk) armed && !rst_n && w_partial_q);
  c_reset_b_due :
  cover property (@(posedge clk) armed && !rst_n && b_due_q);
  c_reset_ar_no_data :
  cover property (@(posedge clk) armed && !rst_n && ar_no_data_q);
  c_reset_r_partial :
  cover property (@(posedge clk) armed && !rst_n && r_partial_q);

endmodule
