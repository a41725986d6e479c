module hbf_ingress
  import hbf_pkg::*;
  import hbf_ingress_pkg::*;
#(
    parameter int unsigned SYNC_STAGES = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [PORTS-1:0]                          afe_clk,
    input logic [PORTS-1:0]                          afe_rst_n,
    input logic [PORTS-1:0][LANES-1:0][SAMPLE_W-1:0] afe_data,
    input logic                                      tx_trigger,

    hbf_ctl_if.ingress ctl,
    hbf_evt_if.ingress evt,
    hbf_row_if.ingress row
);

  afe_entry_t [PORTS-1:0] head;
  logic [PORTS-1:0] head_valid;
  logic [PORTS-1:0] head_mark;
  logic [PORTS-1:0] head_gap;
  logic [PORTS-1:0] head_pop;
  logic [PORTS-1:0] core_run;
  logic [PORTS-1:0] wptr_moved;
  sample_t [PORTS-1:0][LANES-1:0] head_data;

  logic trigger_sync;
  logic trigger_seen;
  logic core_trigger;

  logic batch_room;
  logic row_valid;
  logic [PORTS-1:0] row_present;
  logic [BLOCK_ROW_W-1:0] row_slot;

  // afe ports
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    hbf_afe_port #(
        .SYNC_STAGES(SYNC_STAGES)
    ) u_port (
        .afe_clk   (afe_clk[p]),
        .afe_rst_n (afe_rst_n[p]),
        .afe_data  (afe_data[p]),
        .tx_trigger(tx_trigger),
        .clk       (clk),
        .rst_n     (rst_n),
        .head_valid(head_valid[p]),
        .head      (head[p]),
        .head_pop  (head_pop[p]),
        .core_run  (core_run[p]),
        .wptr_moved(wptr_moved[p])
    );

    assign head_mark[p] = head[p].mark;
    assign head_gap[p]  = head[p].gap;
    assign head_data[p] = head[p].data;
  end

  // core copy of the trigger
  hbf_sync #(
      .STAGES     (TRIGGER_STAGES),
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_trigger_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (tx_trigger),
      .q    (trigger_sync)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trigger_seen <= 1'b1;
    end else begin
      trigger_seen <= trigger_sync;
    end
  end

  assign core_trigger = trigger_sync && !trigger_seen;
  assign evt.core_trigger = core_trigger;

  // alignment
  hbf_ingress_align u_align (
      .clk            (clk),
      .rst_n          (rst_n),
      .head_valid     (head_valid),
      .head_mark      (head_mark),
      .head_gap       (head_gap),
      .core_run       (core_run),
      .wptr_moved     (wptr_moved),
      .head_pop       (head_pop),
      .gather_cycles  (ctl.glb.gather_cycles),
      .loss_cycles    (ctl.loss_cycles),
      .rejoin_cycles  (evt.rejoin_cycles),
      .reach_rows     (evt.reach_rows),
      .chan_mask      (ctl.chan_mask),
      .core_trigger   (core_trigger),
      .batch_room     (batch_room),
      .row_valid      (row_valid),
      .row_present    (row_present),
      .row_slot       (row_slot),
      .start          (evt.start),
      .start_row      (evt.start_row),
      .start_missing  (evt.start_missing),
      .start_realigned(evt.start_realigned),
      .data_end       (evt.data_end),
      .data_end_row   (evt.data_end_row),
      .port_lost      (evt.port_lost),
      .admitted       (evt.admitted)
  );

  // sample processing and batch
  hbf_ingress_batch u_batch (
      .clk          (clk),
      .rst_n        (rst_n),
      .row_valid    (row_valid),
      .row_present  (row_present),
      .row_slot     (row_slot),
      .row_raw      (head_data),
      .batch_room   (batch_room),
      .pattern_mode (ctl.glb.pattern_mode),
      .pattern_word (ctl.glb.pattern_word),
      .chan_mask    (ctl.chan_mask),
      .tbl_valid    (ctl.tbl_valid),
      .tbl_id       (ctl.tbl_id),
      .tbl_index    (ctl.tbl_index),
      .tbl_data     (ctl.tbl_data[SAMPLE_W-1:0]),
      .pattern_error(ctl.pattern_error),
      .take         (row.take),
      .count        (row.count),
      .first_row    (row.first_row),
      .data         (row.data)
  );

endmodule
