module hbf_ctl
  import hbf_pkg::*;
  import hbf_ctl_pkg::*;
#(
    parameter int unsigned RATE_LIMIT_KHZ = 40984
) (
    input logic clk,
    input logic rst_n,
    hbf_axil_if.slave axil,
    hbf_ctl_if.ctl ctl,
    hbf_evt_if.ctl evt,
    output logic irq
);

  logic [SEQ_LEN_W-1:0] seq_len;
  logic swap_request;
  logic table_busy;
  logic active_bank;

  // register side of the shadow bank
  logic evt_we;
  logic [EVT_ADDR_W-1:0] evt_waddr;
  logic [31:0] evt_wdata;
  logic evt_re;
  logic [EVT_ADDR_W-1:0] evt_raddr;
  logic evt_read_bank;
  logic [31:0] evt_rdata;

  // staging and checker reads
  logic stage_re;
  logic stage_bank;
  logic [EVT_ADDR_W-1:0] stage_raddr;
  logic check_re;
  logic check_read_bank;
  logic [EVT_ADDR_W-1:0] check_raddr;
  logic [31:0] check_rdata;
  logic [31:0] bank_rdata[2];
  logic [1:0] bank_re;
  logic [1:0] bank_we;
  logic [EVT_ADDR_W-1:0] bank_raddr[2];

  logic check_start;
  logic [SEQ_LEN_W-1:0] check_length;
  logic check_busy;
  logic check_done;
  logic check_accepted;
  logic [ENTRY_W-1:0] check_index;
  check_reason_e check_reason;
  logic [15:0] check_span_max;
  logic [ENTRY_W-1:0] check_span_entry;

  logic realigned;
  logic port_missing;
  logic skipped;
  logic swap_refused;
  logic swap_done;
  logic [31:0] trigger_count;
  logic [31:0] swap_trigger;
  logic [31:0] seq_status;
  logic [31:0] swap_status;
  logic [31:0] ctx_state;
  logic [31:0] engine_state;
  logic [31:0] hold_delay;

  // hold-off figures, one half of the table per bank
  logic check_figure_we;
  logic [ENTRY_W-1:0] check_figure_entry;
  figure_t check_figure_data;
  logic stage_figure_re;
  logic [FIGURE_ADDR_W-1:0] stage_figure_raddr;
  logic figure_re;
  logic [FIGURE_ADDR_W-1:0] figure_raddr;
  figure_t figure_rdata;
  logic [ENTRY_W-1:0] view_index;
  logic view_shadow;
  logic view_load;
  logic view_pending;
  logic view_ret;
  figure_t figure_view;

  hbf_ctl_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .axil            (axil),
      .glb             (ctl.glb),
      .chan_mask       (ctl.chan_mask),
      .seq_len         (seq_len),
      .swap_request    (swap_request),
      .tbl_valid       (ctl.tbl_valid),
      .tbl_id          (ctl.tbl_id),
      .tbl_index       (ctl.tbl_index),
      .tbl_data        (ctl.tbl_data),
      .table_busy      (table_busy),
      .evt_we          (evt_we),
      .evt_waddr       (evt_waddr),
      .evt_wdata       (evt_wdata),
      .evt_re          (evt_re),
      .evt_raddr       (evt_raddr),
      .evt_rdata       (evt_rdata),
      .pattern_error   (ctl.pattern_error),
      .port_lost       (|evt.port_lost),
      .realigned       (realigned),
      .port_missing    (port_missing),
      .skipped         (skipped),
      .swap_refused    (swap_refused),
      .swap_done       (swap_done),
      .desc_written    (ctl.out_desc_written),
      .desc_write_index(ctl.out_desc_write_index),
      .frame_dropped   (ctl.out_frame_dropped),
      .read_error      (ctl.out_read_error),
      .write_error     (ctl.out_write_error),
      .seq_status      (seq_status),
      .swap_status     (swap_status),
      .swap_trigger    (swap_trigger),
      .check_span      ({10'd0, check_span_entry, check_span_max}),
      .trigger_count   (trigger_count),
      .ctx_state       (ctx_state),
      .engine_state    (engine_state),
      .hold_delay      (hold_delay),
      .figure_index    (view_index),
      .figure_shadow   (view_shadow),
      .figure_load     (view_load),
      .figure_view     (figure_view),
      .irq             (irq)
  );

  hbf_ctl_check #(
      .RATE_LIMIT_KHZ(RATE_LIMIT_KHZ)
  ) u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (check_start),
      .length     (check_length),
      .re         (check_re),
      .raddr      (check_raddr),
      .rdata      (check_rdata),
      .busy       (check_busy),
      .done       (check_done),
      .accepted   (check_accepted),
      .tbl_valid  (ctl.tbl_valid),
      .tbl_id     (ctl.tbl_id),
      .tbl_index  (ctl.tbl_index),
      .tbl_data   (ctl.tbl_data),
      .fail_index (check_index),
      .fail_reason(check_reason),
      .span_max   (check_span_max),
      .span_entry (check_span_entry),
      .figure_we  (check_figure_we),
      .figure_entry(check_figure_entry),
      .figure_data(check_figure_data)
  );

  hbf_ctl_seq u_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .enable             (ctl.glb.enable),
      .chan_mask          (ctl.chan_mask),
      .glb_loss_cycles    (ctl.glb.loss_cycles),
      .seq_len            (seq_len),
      .swap_request       (swap_request),
      .evt_we             (evt_we),
      .evt_waddr          (evt_waddr),
      .evt_frame_first    (evt_wdata[16]),
      .stage_re           (stage_re),
      .stage_bank         (stage_bank),
      .stage_raddr        (stage_raddr),
      .bank_rdata         (bank_rdata),
      .figure_re          (stage_figure_re),
      .figure_raddr       (stage_figure_raddr),
      .figure_rdata       (figure_rdata),
      .check_start        (check_start),
      .check_length       (check_length),
      .check_busy         (check_busy),
      .check_done         (check_done),
      .check_accepted     (check_accepted),
      .check_index        (check_index),
      .check_reason       (check_reason),
      .evt_start          (evt.start),
      .evt_start_row      (evt.start_row),
      .evt_start_missing  (evt.start_missing),
      .evt_start_realigned(evt.start_realigned),
      .evt_data_end       (evt.data_end),
      .evt_data_end_row   (evt.data_end_row),
      .evt_port_lost      (evt.port_lost),
      .evt_core_trigger   (evt.core_trigger),
      .ctx_allocated      (ctl.ctx_allocated),
      .ctx_cfg            (ctl.ctx_cfg),
      .ctx_run            (ctl.ctx_run),
      .loss_cycles        (ctl.loss_cycles),
      .rejoin_cycles      (evt.rejoin_cycles),
      .reach_rows         (evt.reach_rows),
      .prep_valid         (ctl.prep_valid),
      .prep_ctx           (ctl.prep_ctx),
      .prep_start         (ctl.prep_start),
      .prep_done          (ctl.prep_done),
      .eng_ctx            (ctl.eng_ctx),
      .eng_busy           (ctl.eng_busy),
      .release_valid      (ctl.release_valid),
      .release_ctx        (ctl.release_ctx),
      .active_bank        (active_bank),
      .table_busy         (table_busy),
      .realigned          (realigned),
      .port_missing       (port_missing),
      .skipped            (skipped),
      .swap_refused       (swap_refused),
      .swap_done          (swap_done),
      .trigger_count      (trigger_count),
      .swap_trigger       (swap_trigger),
      .seq_status         (seq_status),
      .swap_status        (swap_status),
      .ctx_state          (ctx_state),
      .engine_state       (engine_state),
      .hold_delay         (hold_delay)
  );

  // bank port selection
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      if (stage_re && stage_bank == b[0]) begin
        bank_re[b] = 1'b1;
        bank_raddr[b] = stage_raddr;
      end else begin
        bank_re[b] = (b[0] != active_bank) && (check_re || evt_re);
        bank_raddr[b] = check_re ? check_raddr : evt_raddr;
      end
      bank_we[b] = evt_we && (b[0] != active_bank);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_read_bank   <= 1'b0;
      check_read_bank <= 1'b0;
    end else begin
      evt_read_bank   <= !active_bank;
      check_read_bank <= !active_bank;
    end
  end

  assign evt_rdata   = bank_rdata[evt_read_bank];
  assign check_rdata = bank_rdata[check_read_bank];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    hbf_ram_1r1w #(
        .WORDS(BANK_WORDS_EVT),
        .WIDTH(32)
    ) u_bank (
        .clk  (clk),
        .re   (bank_re[b]),
        .raddr(bank_raddr[b]),
        .rdata(bank_rdata[b]),
        .we   (bank_we[b]),
        .waddr(evt_waddr),
        .wdata(evt_wdata)
    );
  end

  // figure table; the checker writes the shadow half, and a view load waits
  // for a cycle in which staging does not read
  assign figure_re = stage_figure_re || view_pending;
  assign figure_raddr = stage_figure_re ? stage_figure_raddr :
      {view_shadow ? !active_bank : active_bank, view_index};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      view_pending <= 1'b0;
      view_ret <= 1'b0;
      figure_view <= '0;
    end else begin
      view_ret <= view_pending && !stage_figure_re;
      if (view_load) begin
        view_pending <= 1'b1;
      end else if (!stage_figure_re) begin
        view_pending <= 1'b0;
      end
      if (view_ret) begin
        figure_view <= figure_rdata;
      end
    end
  end

  hbf_ram_1r1w #(
      .WORDS(FIGURE_WORDS),
      .WIDTH($bits(figure_t))
  ) u_figures (
      .clk  (clk),
      .re   (figure_re),
      .raddr(figure_raddr),
      .rdata(figure_rdata),
      .we   (check_figure_we),
      .waddr({!active_bank, check_figure_entry}),
      .wdata(check_figure_data)
  );

endmodule
