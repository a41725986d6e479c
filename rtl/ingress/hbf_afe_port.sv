module hbf_afe_port
  import hbf_pkg::*;
  import hbf_ingress_pkg::*;
#(
    parameter int unsigned SYNC_STAGES = 2
) (
    // frame clock domain
    input logic                           afe_clk,
    input logic                           afe_rst_n,
    input logic [LANES-1:0][SAMPLE_W-1:0] afe_data,
    input logic                           tx_trigger,

    // core domain
    input  logic       clk,
    input  logic       rst_n,
    output logic       head_valid,
    output afe_entry_t head,
    input  logic       head_pop,
    output logic       core_run,
    output logic       wptr_moved
);

  logic trigger_prev;
  logic dropped;
  logic write_ready;
  logic write_run;
  afe_entry_t entry;
  logic [AFE_ENTRY_W-1:0] head_bits;

  // previous trigger level
  // it resets high, so that a trigger already high at reset release is not
  // taken as a mark.
  always_ff @(posedge afe_clk) begin
    if (!afe_rst_n) begin
      trigger_prev <= 1'b1;
    end else begin
      trigger_prev <= tx_trigger;
    end
  end

  // gap flag after a sample dropped on a full fifo
  always_ff @(posedge afe_clk) begin
    if (!afe_rst_n || !write_run) begin
      dropped <= 1'b0;
    end else begin
      dropped <= !write_ready;
    end
  end

  // write the sample and trigger into the fifo on the edge that takes them.
  // a capture stage in front would strand the last sample before a clock stop.
  always_comb begin
    entry.gap  = dropped;
    entry.mark = tx_trigger && !trigger_prev;
    for (int l = 0; l < LANES; l++) begin
      entry.data[l] = afe_data[l];
    end
  end

  hbf_afe_fifo #(
      .WIDTH      (AFE_ENTRY_W),
      .DEPTH      (AFE_FIFO_DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_fifo (
      .wclk       (afe_clk),
      .wrst_n     (afe_rst_n),
      .wvalid     (1'b1),
      .wdata      (entry),
      .wready     (write_ready),
      .wrun       (write_run),
      .rclk       (clk),
      .rrst_n     (rst_n),
      .rvalid     (head_valid),
      .rdata      (head_bits),
      .rready     (head_pop),
      .rrun       (core_run),
      .rwptr_moved(wptr_moved)
  );

  assign head = afe_entry_t'(head_bits);

endmodule
