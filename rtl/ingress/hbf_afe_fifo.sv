module hbf_afe_fifo #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 16,
    parameter int unsigned SYNC_STAGES = 2,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned PTR_W = ADDR_W + 1
) (
    // write half, frame clock domain
    input  logic             wclk,
    input  logic             wrst_n,
    input  logic             wvalid,
    input  logic [WIDTH-1:0] wdata,
    output logic             wready,
    output logic             wrun,

    // read half, core clock domain
    input  logic             rclk,
    input  logic             rrst_n,
    output logic             rvalid,
    output logic [WIDTH-1:0] rdata,
    input  logic             rready,
    output logic             rrun,
    output logic             rwptr_moved
);

  logic core_ready;
  logic afe_ready;
  logic core_ready_w;
  logic afe_ready_r;
  logic wptr_cleared;

  logic [PTR_W-1:0] wptr_bin;
  logic [PTR_W-1:0] wptr_gray;
  logic [PTR_W-1:0] rptr_gray_w;
  logic [PTR_W-1:0] rptr_bin;
  logic [PTR_W-1:0] rptr_gray;
  logic [PTR_W-1:0] wptr_gray_r;
  logic [PTR_W-1:0] wptr_gray_seen;
  logic [PTR_W-1:0] wptr_bin_next;
  logic [PTR_W-1:0] rptr_bin_next;
  logic full;
  logic empty;
  logic write;
  logic read;

  function automatic logic [PTR_W-1:0] to_gray(input logic [PTR_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  // reset handshake
  // the core's copy of the afe level resets high, so that a core reset of any
  // length waits until the afe side has dropped its level in answer.
  hbf_sync #(
      .STAGES     (SYNC_STAGES),
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_core_ready_sync (
      .clk  (wclk),
      .rst_n(wrst_n),
      .d    (core_ready),
      .q    (core_ready_w)
  );

  hbf_sync #(
      .STAGES     (SYNC_STAGES),
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_afe_ready_sync (
      .clk  (rclk),
      .rst_n(rrst_n),
      .d    (afe_ready),
      .q    (afe_ready_r)
  );

  // the afe level drops with the write pointer held, the pointer clears at
  // the next frame edge, and the level rises one edge after that at the
  // earliest. The pointer then changes only while the core half is held, and
  // a low level always means a stopped afe half on its way to pointer zero.
  always_ff @(posedge wclk) begin
    if (!wrst_n) begin
      afe_ready    <= 1'b0;
      wptr_cleared <= 1'b0;
    end else begin
      afe_ready    <= core_ready_w && (afe_ready || wptr_cleared);
      wptr_cleared <= !afe_ready;
    end
  end

  always_ff @(posedge rclk) begin
    if (!rrst_n) begin
      core_ready <= 1'b0;
    end else if (!afe_ready_r) begin
      core_ready <= 1'b1;
    end
  end

  // neither half moves in a cycle in which its own reset is asserted
  assign wrun = wrst_n && afe_ready && core_ready_w;
  assign rrun = rrst_n && core_ready && afe_ready_r;

  // write half
  assign wptr_bin_next = wptr_bin + 1'b1;
  assign full = (wptr_gray == {~rptr_gray_w[PTR_W-1:PTR_W-2], rptr_gray_w[PTR_W-3:0]});
  assign wready = wrun && !full;
  assign write = wvalid && wready;

  always_ff @(posedge wclk) begin
    if (!afe_ready) begin
      wptr_bin  <= '0;
      wptr_gray <= '0;
    end else if (write) begin
      wptr_bin  <= wptr_bin_next;
      wptr_gray <= to_gray(wptr_bin_next);
    end
  end

  hbf_ram_2clk #(
      .WORDS(DEPTH),
      .WIDTH(WIDTH)
  ) u_storage (
      .wclk (wclk),
      .we   (write),
      .waddr(wptr_bin[ADDR_W-1:0]),
      .wdata(wdata),
      .raddr(rptr_bin[ADDR_W-1:0]),
      .rdata(rdata)
  );

  hbf_sync #(
      .STAGES     (SYNC_STAGES),
      .WIDTH      (PTR_W),
      .RESET_VALUE('0)
  ) u_rptr_sync (
      .clk  (wclk),
      .rst_n(wrun),
      .d    (rptr_gray),
      .q    (rptr_gray_w)
  );

  // read half
  hbf_sync #(
      .STAGES     (SYNC_STAGES),
      .WIDTH      (PTR_W),
      .RESET_VALUE('0)
  ) u_wptr_sync (
      .clk  (rclk),
      .rst_n(rrun),
      .d    (wptr_gray),
      .q    (wptr_gray_r)
  );

  assign rptr_bin_next = rptr_bin + 1'b1;
  assign empty = (rptr_gray == wptr_gray_r);
  assign rvalid = rrun && !empty;
  assign read = rvalid && rready;

  // the read pointer clears only on a low afe level, which the afe side
  // drops once it has stopped, so a core reset leaves it held until then
  always_ff @(posedge rclk) begin
    if (!afe_ready_r) begin
      rptr_bin  <= '0;
      rptr_gray <= '0;
    end else if (read) begin
      rptr_bin  <= rptr_bin_next;
      rptr_gray <= to_gray(rptr_bin_next);
    end
  end

  always_ff @(posedge rclk) begin
    if (!rrun) begin
      wptr_gray_seen <= '0;
    end else begin
      wptr_gray_seen <= wptr_gray_r;
    end
  end

  assign rwptr_moved = rrun && (wptr_gray_r != wptr_gray_seen);

endmodule
