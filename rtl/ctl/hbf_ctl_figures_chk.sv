module hbf_ctl_figures_chk (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic busy,
    input logic we
);

  localparam int unsigned FIGURE_CYCLES = 400;

  logic [8:0] cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || !busy) begin
      cycles <= '0;
    end else begin
      cycles <= cycles + 1'b1;
    end
  end

  // set when the last cycle was out of reset, because nothing is registered
  // from a cycle in reset
  logic out_of_reset;

  hbf_reset_history u_reset_history (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_of_reset(out_of_reset)
  );

  a_entry_alone :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !busy && !we);

  a_figures_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> 32'(cycles) < FIGURE_CYCLES);

  a_write_after_busy :
  assert property (@(posedge clk) disable iff (!rst_n) we |-> out_of_reset && $past(busy));

endmodule
