module hbf_afe_fifo_prop #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned SYNC_STAGES = 2,
    parameter int unsigned COUNT_W = 4,
    parameter int unsigned CORE_EDGES = 2
) (
    input logic wclk,
    input logic wrst_request,
    input logic wvalid,
    input logic rclk,
    input logic rrst_request,
    input logic rready
);

  logic wrst_n = 1'b0;
  logic rrst_n = 1'b0;
  logic [COUNT_W-1:0] written = '0;
  logic [COUNT_W-1:0] write_first = '0;
  logic core_ran = 1'b0;
  logic [COUNT_W-1:0] read_next;
  logic [COUNT_W-1:0] read_expected;
  logic [COUNT_W-1:0] fill;
  logic [COUNT_W-1:0] rdata;
  logic wready;
  logic wrun;
  logic rvalid;
  logic rrun;
  logic rwptr_moved;
  logic write;
  logic read;

  // resets are registered on their own clocks, as at the ports
  always_ff @(posedge wclk) begin
    wrst_n <= wrst_request;
  end

  always_ff @(posedge rclk) begin
    rrst_n <= rrst_request;
  end

  // every write carries its sequence number, so a lost, repeated or
  // reordered entry shows as a mismatch at the read side
  hbf_afe_fifo #(
      .WIDTH      (COUNT_W),
      .DEPTH      (DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_fifo (
      .wclk       (wclk),
      .wrst_n     (wrst_n),
      .wvalid     (wvalid),
      .wdata      (written),
      .wready     (wready),
      .wrun       (wrun),
      .rclk       (rclk),
      .rrst_n     (rrst_n),
      .rvalid     (rvalid),
      .rdata      (rdata),
      .rready     (rready),
      .rrun       (rrun),
      .rwptr_moved(rwptr_moved)
  );

  assign write = wvalid && wready;
  assign read  = rvalid && rready;

  // sequence numbers
  // an afe run starts at the next number written, and a core run expects
  // the first entry of the afe run that it is paired with. Entries of an
  // afe run that ends before the core sees it may still be read.
  always_ff @(posedge wclk) begin
    if (write) begin
      written <= written + 1'b1;
    end
    if (!wrun) begin
      write_first <= written;
    end
  end

  always_ff @(posedge rclk) begin
    core_ran <= rrun;
    if (read) begin
      read_next <= read_expected + 1'b1;
    end else begin
      read_next <= read_expected;
    end
  end

  assign read_expected = core_ran ? read_next : write_first;
  assign fill = written - read_expected;

`ifdef FORMAL
  // power-up
  // both halves start from unknown state, so each reset is held until its
  // clock has risen under it once, as a power-on reset does.
  logic write_reset_seen = 1'b0;
  logic read_reset_seen = 1'b0;

  always_ff @(posedge wclk) begin
    if (!wrst_n) begin
      write_reset_seen <= 1'b1;
    end
  end

  always_ff @(posedge rclk) begin
    if (!rrst_n) begin
      read_reset_seen <= 1'b1;
    end
  end

  always_comb begin
    assume (write_reset_seen || !wrst_n);
    assume (read_reset_seen || !rrst_n);
  end

  // clock ratio
  // at least CORE_EDGES core edges fall between two frame edges. 333 MHz
  // against at most 40 MHz gives 8.
  logic [1:0] frame_edges = '0;
  logic [1:0] frame_seen = '0;
  logic [3:0] core_edges = 4'(CORE_EDGES);

  always_ff @(posedge wclk) begin
    frame_edges <= frame_edges + 1'b1;
  end

  always_ff @(posedge rclk) begin
    frame_seen <= frame_edges;
    if (frame_edges != frame_seen) begin
      core_edges <= 4'd1;
    end else if (core_edges < 4'(CORE_EDGES)) begin
      core_edges <= core_edges + 1'b1;
    end
  end

  always_comb begin
    assume (frame_edges == frame_seen ||
            (frame_edges == frame_seen + 1'b1 && core_edges >= 4'(CORE_EDGES)));
  end

`ifdef COVER
  // reset sequences in mid-traffic that the depth must hold
  logic read_any = 1'b0;
  logic afe_reset_mid = 1'b0;
  logic core_reset_mid = 1'b0;
  logic [COUNT_W-1:0] afe_first = '0;

  always_ff @(posedge rclk) begin
    if (read) begin
      read_any <= 1'b1;
    end
    if (!rrst_n && read_any) begin
      core_reset_mid <= 1'b1;
    end
  end

  always_ff @(posedge wclk) begin
    if (!wrst_n && read_any && !afe_reset_mid) begin
      afe_reset_mid <= 1'b1;
      afe_first <= written;
    end
  end

  always_ff @(posedge rclk) begin
    cover (read && afe_reset_mid && rdata == afe_first && wrst_n);
    cover (read && core_reset_mid && rrst_n);
    cover (read && afe_reset_mid && core_reset_mid && rdata == afe_first);
  end
`endif

  // one-expression forms for the proof
  always_ff @(posedge rclk) begin
    assert (!core_ran || fill <= COUNT_W'(DEPTH));
    assert (!read || rdata == read_expected);
    assert (!read || fill != '0);
  end

  always_ff @(posedge wclk) begin
    assert (!core_ran || !write || fill < COUNT_W'(DEPTH));
  end
`else
  // concurrent forms for simulation
  a_fill_in_range :
  assert property (@(posedge rclk) core_ran |-> fill <= COUNT_W'(DEPTH));

  a_data_in_order :
  assert property (@(posedge rclk) read |-> rdata == read_expected);

  a_no_read_of_empty :
  assert property (@(posedge rclk) read |-> fill != '0);

  a_no_write_of_full :
  assert property (@(posedge wclk) core_ran && write |-> fill < COUNT_W'(DEPTH));
`endif

endmodule
