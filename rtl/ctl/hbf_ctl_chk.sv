module hbf_ctl_chk
  import hbf_pkg::*;
  import hbf_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic awvalid,
    input logic awready,
    input logic wready,
    input logic arvalid,
    input logic arready,
    input logic bvalid,
    input logic bready,
    input logic [1:0] bresp,
    input logic rvalid,
    input logic rready,
    input logic [31:0] rdata,
    input logic [1:0] rresp,

    input logic stage_re,
    input logic stage_bank,
    input logic check_re,
    input logic check_start,
    input logic [SEQ_LEN_W-1:0] check_length,
    input logic [EVT_ADDR_W-1:0] check_raddr,
    input logic evt_re,
    input logic evt_we,
    input logic active_bank,
    input logic table_busy,

    input logic [CONTEXTS-1:0] ctx_allocated,
    input event_cfg_t ctx_cfg[CONTEXTS],
    input logic prep_valid,
    input ctx_t prep_ctx,
    input logic prep_start,
    input logic prep_done,
    input logic release_valid,
    input ctx_t release_ctx,

    input logic check_figure_we,
    input logic stage_figure_re,
    input logic view_pending
);

  // bus handshakes
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !awready && !wready && !arready && !bvalid && !rvalid);

  a_aw_w_together :
  assert property (@(posedge clk) disable iff (!rst_n) awready == wready);

  a_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) awready |-> awvalid);

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ));

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) arready |-> arvalid && !rvalid);

  // bank ports
  a_shadow_port_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_re && stage_bank != active_bank |-> !check_re && !evt_re);

  // both walks stay inside the requested length
  logic [SEQ_LEN_W-1:0] walk_length;

  always_ff @(posedge clk) begin
    if (check_start) begin
      walk_length <= check_length;
    end
  end

  a_walk_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_re |-> SEQ_LEN_W'(check_raddr[EVT_ADDR_W-1:EVENT_WORD_W]) < walk_length);

  a_checker_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(check_re && evt_re));

  a_no_write_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) evt_we |-> !table_busy);

  // figure table
  a_figures_while_checking :
  assert property (@(posedge clk) disable iff (!rst_n) check_figure_we |-> table_busy);

  a_view_waits_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      view_pending && stage_figure_re |=> !stage_figure_re);

  // contexts
  a_prep_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      prep_valid && !prep_start |=> prep_valid && $stable(
      prep_ctx
  ));

  // allocations still waiting for prep_start, and for prep_done
  logic [CONTEXTS-1:0] allocated_prev;
  logic [CONTEXTS-1:0] prep_waiting;
  logic [CONTEXTS-1:0] prep_running;
  ctx_t prep_started_ctx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated_prev <= '0;
      prep_waiting <= '0;
      prep_running <= '0;
      prep_started_ctx <= '0;
    end else begin
      allocated_prev <= ctx_allocated;
      if (prep_done) begin
        prep_running[prep_started_ctx] <= 1'b0;
      end
      if (prep_valid && prep_start) begin
        prep_waiting[prep_ctx] <= 1'b0;
        prep_started_ctx <= prep_ctx;
      end
      for (int c = 0; c < CONTEXTS; c++) begin
        if (ctx_allocated[c] && !allocated_prev[c]) begin
          prep_waiting[c] <= 1'b1;
          prep_running[c] <= 1'b1;
        end
      end
    end
  end

  a_prep_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
      prep_valid |-> prep_waiting[prep_ctx] || ctx_allocated[prep_ctx] && !allocated_prev[prep_ctx]);

  a_release_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> ctx_allocated[release_ctx]);

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    event_cfg_t cfg_prev;

    always_ff @(posedge clk) begin
      cfg_prev <= ctx_cfg[c];
    end

    a_alloc_prepared :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_allocated[c] && !allocated_prev[c] |-> !prep_running[c]);

    a_cfg_fixed :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ctx_allocated[c] && allocated_prev[c]) || prep_running[c] |-> ctx_cfg[c] == cfg_prev);
  end

endmodule
