module hbf_top
  import hbf_pkg::*;
#(
    parameter int unsigned SYNC_STAGES = 2
) (
    input logic clk,
    input logic rst_n,

    // AFE ports
    input logic [PORTS-1:0] afe_clk,
    input logic [PORTS-1:0] afe_rst_n,
    input logic [PORTS-1:0][LANES-1:0][SAMPLE_W-1:0] afe_data,

    // transmit trigger, launched on the falling ADC clock edge
    input logic tx_trigger,

    // AXI4-Lite slave
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // AXI4 master to DRAM
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [          15:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    output logic irq
);

  hbf_ctl_if ctl_bus ();
  hbf_evt_if evt_bus ();
  hbf_sched_if sched_bus ();
  hbf_row_if row_bus ();
  hbf_ring_if #(.N(GROUPS)) group_ring ();
  hbf_ring_if #(.N(ENGINES)) engine_ring ();
  hbf_seed_if seed_bus ();
  hbf_prod_if #(.N(ENGINES)) prod_bus ();
  hbf_strm_if rf_strm ();
  hbf_strm_if iq_strm ();
  hbf_axil_if axil_bus ();
  hbf_axi_if axi_bus ();

  // flat ports to bus interfaces
  assign axil_bus.awaddr = s_axil_awaddr;
  assign axil_bus.awprot = s_axil_awprot;
  assign axil_bus.awvalid = s_axil_awvalid;
  assign s_axil_awready = axil_bus.awready;
  assign axil_bus.wdata = s_axil_wdata;
  assign axil_bus.wstrb = s_axil_wstrb;
  assign axil_bus.wvalid = s_axil_wvalid;
  assign s_axil_wready = axil_bus.wready;
  assign s_axil_bresp = axil_bus.bresp;
  assign s_axil_bvalid = axil_bus.bvalid;
  assign axil_bus.bready = s_axil_bready;
  assign axil_bus.araddr = s_axil_araddr;
  assign axil_bus.arprot = s_axil_arprot;
  assign axil_bus.arvalid = s_axil_arvalid;
  assign s_axil_arready = axil_bus.arready;
  assign s_axil_rdata = axil_bus.rdata;
  assign s_axil_rresp = axil_bus.rresp;
  assign s_axil_rvalid = axil_bus.rvalid;
  assign axil_bus.rready = s_axil_rready;

  assign m_axi_awid = axi_bus.awid;
  assign m_axi_awaddr = axi_bus.awaddr;
  assign m_axi_awlen = axi_bus.awlen;
  assign m_axi_awsize = axi_bus.awsize;
  assign m_axi_awburst = axi_bus.awburst;
  assign m_axi_awcache = axi_bus.awcache;
  assign m_axi_awprot = axi_bus.awprot;
  assign m_axi_awvalid = axi_bus.awvalid;
  assign axi_bus.awready = m_axi_awready;
  assign m_axi_wdata = axi_bus.wdata;
  assign m_axi_wstrb = axi_bus.wstrb;
  assign m_axi_wlast = axi_bus.wlast;
  assign m_axi_wvalid = axi_bus.wvalid;
  assign axi_bus.wready = m_axi_wready;
  assign axi_bus.bid = m_axi_bid;
  assign axi_bus.bresp = m_axi_bresp;
  assign axi_bus.bvalid = m_axi_bvalid;
  assign m_axi_bready = axi_bus.bready;
  assign m_axi_arid = axi_bus.arid;
  assign m_axi_araddr = axi_bus.araddr;
  assign m_axi_arlen = axi_bus.arlen;
  assign m_axi_arsize = axi_bus.arsize;
  assign m_axi_arburst = axi_bus.arburst;
  assign m_axi_arcache = axi_bus.arcache;
  assign m_axi_arprot = axi_bus.arprot;
  assign m_axi_arvalid = axi_bus.arvalid;
  assign axi_bus.arready = m_axi_arready;
  assign axi_bus.rid = m_axi_rid;
  assign axi_bus.rdata = m_axi_rdata;
  assign axi_bus.rresp = m_axi_rresp;
  assign axi_bus.rlast = m_axi_rlast;
  assign axi_bus.rvalid = m_axi_rvalid;
  assign m_axi_rready = axi_bus.rready;

  // control
  hbf_ctl u_ctl (
      .clk (clk),
      .rst_n(rst_n),
      .axil (axil_bus.slave),
      .ctl  (ctl_bus.ctl),
      .evt  (evt_bus.ctl),
      .irq  (irq)
  );

  // front end
  hbf_timebase u_timebase (
      .clk  (clk),
      .rst_n(rst_n),
      .sched(sched_bus.timebase)
  );

  hbf_ingress #(
      .SYNC_STAGES(SYNC_STAGES)
  ) u_ingress (
      .clk       (clk),
      .rst_n     (rst_n),
      .afe_clk   (afe_clk),
      .afe_rst_n (afe_rst_n),
      .afe_data  (afe_data),
      .tx_trigger(tx_trigger),
      .ctl       (ctl_bus.ingress),
      .evt       (evt_bus.ingress),
      .row       (row_bus.ingress)
  );

  hbf_store u_store (
      .clk  (clk),
      .rst_n(rst_n),
      .sched(sched_bus.ring),
      .row  (row_bus.store),
      .ring (group_ring.responder)
  );

  hbf_xbar u_xbar (
      .clk   (clk),
      .rst_n (rst_n),
      .sched (sched_bus.ring),
      .engine(engine_ring.responder),
      .group (group_ring.requester)
  );

  // geometry
  hbf_geom u_geom (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl_bus.geom),
      .seed (seed_bus.geom)
  );

  // beam engines
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    hbf_ring_if #(.N(1)) ring ();
    hbf_prod_if #(.N(1)) prod ();
    ctx_t eng_ctx;
    logic eng_busy;
    logic [hbf_geom_pkg::BLOCK_W-1:0] loaded_block[SLOTS];

    hbf_engine #(
        .ENGINE_INDEX(e)
    ) u_engine (
        .clk         (clk),
        .rst_n       (rst_n),
        .sched       (sched_bus.engine),
        .ctl         (ctl_bus.engine),
        .seed        (seed_bus.engine),
        .ring        (ring.requester),
        .prod        (prod.engine),
        .eng_ctx     (eng_ctx),
        .eng_busy    (eng_busy),
        .loaded_block(loaded_block)
    );

    // gather the engine's ports onto the shared buses
    assign engine_ring.req_valid[e] = ring.req_valid[0];
    assign engine_ring.req_enable[e] = ring.req_enable[0];
    assign engine_ring.req_row[e] = ring.req_row[0];
    assign engine_ring.req_limit_valid[e] = ring.req_limit_valid[0];
    assign engine_ring.req_limit[e] = ring.req_limit[0];
    assign ring.rsp_valid[0] = engine_ring.rsp_valid[e];
    assign ring.rsp_data[0] = engine_ring.rsp_data[e];
    assign ring.rsp_status[0] = engine_ring.rsp_status[e];
    assign ring.committed_row = engine_ring.committed_row;

    assign prod_bus.valid[e] = prod.valid[0];
    assign prod_bus.first[e] = prod.first[0];
    assign prod_bus.last[e] = prod.last[0];
    assign prod_bus.lane[e] = prod.lane[0];
    assign prod_bus.ctx[e] = prod.ctx[0];
    assign prod_bus.slot[e] = prod.slot[0];
    assign prod_bus.depth[e] = prod.depth[0];
    assign prod_bus.line_end[e] = prod.line_end[0];
    assign prod_bus.tag_only[e] = prod.tag_only[0];
    assign prod_bus.flags[e] = prod.flags[0];
    assign prod.credit[0] = prod_bus.credit[e];

    assign ctl_bus.eng_ctx[e] = eng_ctx;
    assign ctl_bus.eng_busy[e] = eng_busy;
    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      assign seed_bus.loaded_block[e][s] = loaded_block[s];
    end
  end

  // summation, I/Q and output
  hbf_sum u_sum (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl_bus.sum),
      .prod (prod_bus.sum),
      .strm (rf_strm.source)
  );

  hbf_iq u_iq (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl_bus.iq),
      .rf   (rf_strm.sink),
      .iq   (iq_strm.source)
  );

  hbf_out u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl_bus.out),
      .strm (iq_strm.sink),
      .axi  (axi_bus.master)
  );

endmodule
