module hbf_tb_axi_chk
  import hbf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [  AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [           7:0] awlen,
    input logic [           2:0] awsize,
    input logic [           1:0] awburst,
    input logic [           3:0] awcache,
    input logic [           2:0] awprot,
    input logic                  awvalid,
    input logic                  awready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [          15:0] wstrb,
    input logic                  wlast,
    input logic                  wvalid,
    input logic                  wready,
    input logic [  AXI_ID_W-1:0] bid,
    input logic [           1:0] bresp,
    input logic                  bvalid,
    input logic                  bready,
    input logic [  AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [           7:0] arlen,
    input logic [           2:0] arsize,
    input logic [           1:0] arburst,
    input logic [           3:0] arcache,
    input logic [           2:0] arprot,
    input logic                  arvalid,
    input logic                  arready,
    input logic [  AXI_ID_W-1:0] rid,
    input logic [AXI_DATA_W-1:0] rdata,
    input logic [           1:0] rresp,
    input logic                  rlast,
    input logic                  rvalid,
    input logic                  rready
);

  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_16 = 3'd4;

  // ids seen first after reset, one per direction
  logic aw_id_seen;
  logic [AXI_ID_W-1:0] aw_id_first;
  logic ar_id_seen;
  logic [AXI_ID_W-1:0] ar_id_first;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_id_seen <= 1'b0;
      ar_id_seen <= 1'b0;
    end else begin
      if (awvalid && !aw_id_seen) begin
        aw_id_seen  <= 1'b1;
        aw_id_first <= awid;
      end
      if (arvalid && !ar_id_seen) begin
        ar_id_seen  <= 1'b1;
        ar_id_first <= arid;
      end
    end
  end

  // Resets and cycles seen with rst_n low, and the edges in a row that
  // sampled it low before the current one, for the reports.
  int resets;
  longint reset_cycles;
  int reset_run;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (reset_run == 0) resets++;
      reset_cycles++;
    end
    reset_run <= rst_n ? 0 : reset_run + 1;
  end

  // Every valid and ready of the master is low while rst_n is low. The first
  // cycle counts, in which no edge has sampled rst_n yet and the outputs
  // come from the registers as they were before the reset.
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !awvalid && !wvalid && !bready && !arvalid && !rready)
  else
    hbf_tb_pkg::fail($sformatf(
        "AXI4 master in cycle %0d of a reset, ending at edge %0d: awvalid %0b wvalid %0b bready %0b arvalid %0b rready %0b, expected all 0",
        $sampled(reset_run) + 1, hbf_tb_pkg::clk_edge_after($realtime) - 1, $sampled(awvalid),
        $sampled(wvalid), $sampled(bready), $sampled(arvalid), $sampled(rready)));

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awvalid, wvalid, arvalid, bready, rready}
  ));

  // valid holds and payload is stable until ready
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ));
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ));

  // full-width incrementing bursts that stay inside a 4 KB page
  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awburst == BURST_INCR &&
      awsize == SIZE_16 && awaddr[3:0] == 4'h0);
  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arburst == BURST_INCR &&
      arsize == SIZE_16 && araddr[3:0] == 4'h0);
  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |->
      {1'b0, awaddr[11:0]} + ({5'd0, awlen} + 13'd1) * 13'd16 <= 13'd4096);
  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |->
      {1'b0, araddr[11:0]} + ({5'd0, arlen} + 13'd1) * 13'd16 <= 13'd4096);

  // attributes of every burst
  a_aw_attr :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awlen == 8'd3 &&
      awcache == 4'b0011 && awprot == 3'b000 && awaddr[5:0] == 6'd0);
  a_ar_attr :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arlen == 8'd3 &&
      arcache == 4'b0011 && arprot == 3'b000 && araddr[5:0] == 6'd0);
  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == '1);

  // responses always have room
  a_b_ready :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bready);
  a_r_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rready);

  // one id per direction
  a_aw_id :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && aw_id_seen |-> awid == aw_id_first);
  a_ar_id :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && ar_id_seen |-> arid == ar_id_first);

endmodule
