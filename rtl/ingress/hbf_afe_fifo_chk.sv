module hbf_afe_fifo_chk #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned PTR_W = 5
) (
    input logic             wclk,
    input logic             wrst_n,
    input logic             wrun,
    input logic             write,
    input logic [PTR_W-1:0] wptr_bin,
    input logic [PTR_W-1:0] wptr_gray,
    input logic [PTR_W-1:0] rptr_gray_w,

    input logic             rclk,
    input logic             rrst_n,
    input logic             rrun,
    input logic             read,
    input logic [PTR_W-1:0] rptr_bin,
    input logic [PTR_W-1:0] rptr_gray,
    input logic [PTR_W-1:0] wptr_gray_r
);

  function automatic logic [PTR_W-1:0] to_binary(input logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] value;
    value[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      value[i] = value[i+1] ^ gray[i];
    end
    return value;
  endfunction

  logic [PTR_W-1:0] write_fill;
  logic [PTR_W-1:0] read_fill;

  assign write_fill = wptr_bin - to_binary(rptr_gray_w);
  assign read_fill  = to_binary(wptr_gray_r) - rptr_bin;

  // gray pointers move one bit at a time
  a_wptr_one_bit :
  assert property (@(posedge wclk) disable iff (!wrun) $countones(
      wptr_gray ^ $past(wptr_gray)
  ) <= 1);

  a_rptr_one_bit :
  assert property (@(posedge rclk) disable iff (!rrun) $countones(
      rptr_gray ^ $past(rptr_gray)
  ) <= 1);

  a_wptr_seen_one_bit :
  assert property (@(posedge rclk) disable iff (!rrun) $countones(
      wptr_gray_r ^ $past(wptr_gray_r)
  ) <= 1);

  a_wptr_gray_matches :
  assert property (@(posedge wclk) disable iff (!wrun) wptr_gray == (wptr_bin ^ (wptr_bin >> 1)));

  a_rptr_gray_matches :
  assert property (@(posedge rclk) disable iff (!rrun) rptr_gray == (rptr_bin ^ (rptr_bin >> 1)));

  // no overflow or underflow
  a_write_fill :
  assert property (@(posedge wclk) disable iff (!wrun) write_fill <= PTR_W'(DEPTH));

  a_write_not_full :
  assert property (@(posedge wclk) disable iff (!wrun) write |-> write_fill < PTR_W'(DEPTH));

  a_read_fill :
  assert property (@(posedge rclk) disable iff (!rrun) read_fill <= PTR_W'(DEPTH));

  a_read_not_empty :
  assert property (@(posedge rclk) disable iff (!rrun) read |-> read_fill != '0);

  // held halves stay at zero and move nothing
  a_write_held :
  assert property (@(posedge wclk) !wrun |=> wptr_bin == '0);

  a_read_held :
  assert property (@(posedge rclk) !rrun |=> rptr_bin == '0);

  a_no_write_in_reset :
  assert property (@(posedge wclk) !wrst_n |-> !write);

  a_no_read_in_reset :
  assert property (@(posedge rclk) !rrst_n |-> !read);

endmodule
