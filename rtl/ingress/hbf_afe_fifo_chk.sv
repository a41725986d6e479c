module hbf_afe_fifo_chk #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned PTR_W = 5
) (
    input logic             wclk,
    input logic             wrst_n,
    input logic             wrun,
    input logic             afe_ready,
    input logic             write,
    input logic [PTR_W-1:0] wptr_bin,
    input logic [PTR_W-1:0] wptr_gray,
    input logic [PTR_W-1:0] rptr_gray_w,

    input logic             rclk,
    input logic             rrst_n,
    input logic             rrun,
    input logic             afe_ready_r,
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

  // $past has no value at the first edge of each clock. These flags are
  // initialized rather than reset, because the pointer rules below must also
  // hold through a reset.
  logic write_past = 1'b0;
  logic read_past = 1'b0;

  always_ff @(posedge wclk) begin
    write_past <= 1'b1;
  end

  always_ff @(posedge rclk) begin
    read_past <= 1'b1;
  end

  // gray pointers move one bit at a time
  // each antecedent looks at the edge that made the change, so a pointer
  // clear while the level was low is not taken for a step.
  a_wptr_one_bit :
  assert property (@(posedge wclk) disable iff (!write_past) $past(
      afe_ready
  ) |-> $countones(
      wptr_gray ^ $past(wptr_gray)
  ) <= 1);

  a_rptr_one_bit :
  assert property (@(posedge rclk) disable iff (!read_past) $past(
      afe_ready_r
  ) |-> $countones(
      rptr_gray ^ $past(rptr_gray)
  ) <= 1);

  a_wptr_seen_one_bit :
  assert property (@(posedge rclk) disable iff (!read_past) $past(
      rrun
  ) |-> $countones(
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

  // pointers held through the handshake
  a_wptr_held :
  assert property (@(posedge wclk) disable iff (!write_past) $past(
      afe_ready
  ) && !$past(
      write
  ) |-> wptr_bin == $past(
      wptr_bin
  ));

  a_wptr_cleared :
  assert property (@(posedge wclk) disable iff (!write_past) !$past(afe_ready) |-> wptr_bin == '0);

  a_rptr_held :
  assert property (@(posedge rclk) disable iff (!read_past) $past(
      afe_ready_r
  ) && !$past(
      read
  ) |-> rptr_bin == $past(
      rptr_bin
  ));

  a_rptr_cleared :
  assert property (@(posedge rclk) disable iff (!read_past) !$past(afe_ready_r) |-> rptr_bin == '0);

  a_afe_low_two_edges :
  assert property (@(posedge wclk) disable iff (!write_past) $fell(afe_ready) |=> !afe_ready);

  a_afe_rise_after_clear :
  assert property (@(posedge wclk) disable iff (!write_past) $rose(
      afe_ready
  ) |-> $past(
      wptr_bin
  ) == '0);

  // a running half never sees the other pointer step back, so a pointer
  // clear reaches the other side only while that side is held
  a_wptr_seen_forward :
  assert property (@(posedge rclk) disable iff (!read_past) $past(
      rrun
  ) |-> PTR_W'(to_binary(
      wptr_gray_r
  ) - to_binary(
      $past(wptr_gray_r)
  )) <= 1);

  a_rptr_seen_forward :
  assert property (@(posedge wclk) disable iff (!write_past) $past(
      wrun
  ) |-> PTR_W'(to_binary(
      rptr_gray_w
  ) - to_binary(
      $past(rptr_gray_w)
  )) <= PTR_W'(DEPTH));

  a_no_write_in_reset :
  assert property (@(posedge wclk) !wrst_n |-> !write);

  a_no_read_in_reset :
  assert property (@(posedge rclk) !rrst_n |-> !read);

endmodule
