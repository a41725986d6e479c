module hbf_geom_chk (
    input logic clk,
    input logic rst_n,
    input logic prep_valid,
    input logic prep_start,
    input logic prep_done,
    input logic line_start,
    input logic line_busy,
    input logic line_write,
    input logic setup_valid,
    input logic done_valid
);

  localparam int unsigned WRITE_GAP = 24;

  logic preparing;
  int unsigned since_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      preparing <= 1'b0;
    end else if (prep_start) begin
      preparing <= 1'b1;
    end else if (prep_done) begin
      preparing <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_write <= WRITE_GAP;
    end else if (line_write) begin
      since_write <= 1;
    end else if (since_write < WRITE_GAP) begin
      since_write <= since_write + 1;
    end
  end

  a_start_requested :
  assert property (@(posedge clk) disable iff (!rst_n) prep_start |-> prep_valid)
  else $error("hbf_geom: preparation started without a request");

  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) prep_done |-> preparing)
  else $error("hbf_geom: preparation done without a start");

  a_one_preparation :
  assert property (@(posedge clk) disable iff (!rst_n) prep_start |-> !preparing)
  else $error("hbf_geom: preparation started twice");

  a_line_idle_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) line_start |-> !line_busy)
  else $error("hbf_geom: line constants restarted while busy");

  // the checker's copy of the line unit divides once per line write
  a_line_write_gap :
  assert property (@(posedge clk) disable iff (!rst_n) line_write |-> since_write >= WRITE_GAP)
  else $error("hbf_geom: line writes closer than %0d cycles", WRITE_GAP);

  a_setup_alone :
  assert property (@(posedge clk) disable iff (!rst_n) setup_valid |-> !done_valid)
  else $error("hbf_geom: setup and done in one cycle");

  a_setup_then_done :
  assert property (@(posedge clk) disable iff (!rst_n) setup_valid |=> done_valid)
  else $error("hbf_geom: setup not followed by its done");

endmodule
