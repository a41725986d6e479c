module hbf_ctl_alloc_prop
  import hbf_pkg::*;
  import hbf_ctl_pkg::*;
#(
    parameter int unsigned ALLOC_WAIT_LIMIT = 15
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic evt_start,
    input logic swap_request,
    input logic [SEQ_LEN_W-1:0] seq_len,
    input logic write_request,
    input logic [EVT_ADDR_W-1:0] write_addr,
    input logic write_frame_first,
    input logic check_done_request,
    input logic check_accept_request,
    input logic prep_start_request,
    input logic prep_done_request,
    input logic [ENGINES-1:0] busy_request,
    input logic [ENGINES-1:0] leave_request,
    input logic release_request,
    input logic read_request,
    input logic read_ready,
    input logic core_trigger_request,
    input figure_t figure_request
);

  localparam int unsigned WAIT_W = $clog2(ALLOC_WAIT_LIMIT + 2);

  // sequencer ports
  logic evt_we;
  logic stage_re;
  logic stage_bank;
  logic [EVT_ADDR_W-1:0] stage_raddr;
  logic [31:0] bank_rdata[2];
  logic check_start;
  logic [SEQ_LEN_W-1:0] check_length;
  logic check_done;
  logic check_accepted;
  logic [CONTEXTS-1:0] ctx_allocated;
  event_cfg_t ctx_cfg[CONTEXTS];
  ctx_run_t ctx_run[CONTEXTS];
  logic [7:0] loss_cycles;
  logic prep_valid;
  ctx_t prep_ctx;
  logic prep_start;
  logic prep_done;
  ctx_t eng_ctx[ENGINES];
  logic [ENGINES-1:0] eng_busy;
  logic release_valid;
  ctx_t release_ctx;
  logic active_bank;
  logic table_busy;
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

  // event data never reaches a property, so the banks read as zero
  assign bank_rdata[0] = '0;
  assign bank_rdata[1] = '0;

  // the register file refuses event-table writes while a swap is in progress
  assign evt_we = write_request && !table_busy;

  hbf_ctl_seq u_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .enable             (enable),
      .chan_mask          ('0),
      .glb_loss_cycles    ('0),
      .seq_len            (seq_len),
      .swap_request       (swap_request),
      .evt_we             (evt_we),
      .evt_waddr          (write_addr),
      .evt_frame_first    (write_frame_first),
      .stage_re           (stage_re),
      .stage_bank         (stage_bank),
      .stage_raddr        (stage_raddr),
      .bank_rdata         (bank_rdata),
      .check_start        (check_start),
      .check_length       (check_length),
      .check_busy         (1'b0),
      .check_done         (check_done),
      .check_accepted     (check_accepted),
      .check_index        ('0),
      .check_reason       (REASON_NONE),
      .figure_re          (),
      .figure_raddr       (),
      .figure_rdata       (figure_request),
      .evt_start          (evt_start),
      .evt_start_row      ('0),
      .evt_start_missing  ('0),
      .evt_start_realigned('0),
      .evt_data_end       (1'b0),
      .evt_data_end_row   ('0),
      .evt_port_lost      ('0),
      .evt_core_trigger   (core_trigger_request),
      .ctx_allocated      (ctx_allocated),
      .ctx_cfg            (ctx_cfg),
      .ctx_run            (ctx_run),
      .loss_cycles        (loss_cycles),
      .rejoin_cycles      (),
      .reach_rows         (),
      .prep_valid         (prep_valid),
      .prep_ctx           (prep_ctx),
      .prep_start         (prep_start),
      .prep_done          (prep_done),
      .eng_ctx            (eng_ctx),
      .eng_busy           (eng_busy),
      .release_valid      (release_valid),
      .release_ctx        (release_ctx),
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

  // register file, read only at SKIP_COUNT
  hbf_axil_if bus ();

  global_cfg_t regs_glb;
  logic [CHANNELS-1:0] regs_chan_mask;
  logic [SEQ_LEN_W-1:0] regs_seq_len;
  logic regs_swap_request;
  logic regs_tbl_valid;
  table_e regs_tbl_id;
  logic [TBL_INDEX_W-1:0] regs_tbl_index;
  logic [31:0] regs_tbl_data;
  logic regs_evt_we;
  logic [EVT_ADDR_W-1:0] regs_evt_waddr;
  logic [31:0] regs_evt_wdata;
  logic regs_evt_re;
  logic [EVT_ADDR_W-1:0] regs_evt_raddr;
  logic irq;

  assign bus.awaddr  = '0;
  assign bus.awprot  = '0;
  assign bus.awvalid = 1'b0;
  assign bus.wdata   = '0;
  assign bus.wstrb   = '0;
  assign bus.wvalid  = 1'b0;
  assign bus.bready  = 1'b1;
  assign bus.araddr  = AXIL_ADDR_W'(REG_SKIP_COUNT);
  assign bus.arprot  = '0;
  assign bus.arvalid = read_request;
  assign bus.rready  = read_ready;

  hbf_ctl_regs u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .axil            (bus.slave),
      .glb             (regs_glb),
      .chan_mask       (regs_chan_mask),
      .seq_len         (regs_seq_len),
      .swap_request    (regs_swap_request),
      .tbl_valid       (regs_tbl_valid),
      .tbl_id          (regs_tbl_id),
      .tbl_index       (regs_tbl_index),
      .tbl_data        (regs_tbl_data),
      .table_busy      (table_busy),
      .evt_we          (regs_evt_we),
      .evt_waddr       (regs_evt_waddr),
      .evt_wdata       (regs_evt_wdata),
      .evt_re          (regs_evt_re),
      .evt_raddr       (regs_evt_raddr),
      .evt_rdata       ('0),
      .pattern_error   ('0),
      .port_lost       (1'b0),
      .realigned       (realigned),
      .port_missing    (port_missing),
      .skipped         (skipped),
      .swap_refused    (swap_refused),
      .swap_done       (swap_done),
      .desc_written    (1'b0),
      .desc_write_index('0),
      .frame_dropped   (1'b0),
      .read_error      (1'b0),
      .write_error     (1'b0),
      .seq_status      (seq_status),
      .swap_status     (swap_status),
      .swap_trigger    (swap_trigger),
      .check_span      ('0),
      .trigger_count   (trigger_count),
      .ctx_state       (ctx_state),
      .engine_state    (engine_state),
      .hold_delay      (hold_delay),
      .figure_index    (),
      .figure_shadow   (),
      .figure_load     (),
      .figure_view     ('0),
      .irq             (irq)
  );

  // configuration checker: answers once per start, and accepts only a legal
  // sequence length
  logic checking;

  assign check_done = check_done_request && checking;
  assign check_accepted = check_accept_request && check_length != '0
      && check_length <= SEQ_LEN_W'(SEQ_ENTRIES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checking <= 1'b0;
    end else if (check_start) begin
      checking <= 1'b1;
    end else if (check_done) begin
      checking <= 1'b0;
    end
  end

  // hbf_geom: starts only a requested preparation, one at a time
  logic preparing;

  assign prep_start = prep_start_request && prep_valid && !preparing;
  assign prep_done  = prep_done_request && preparing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      preparing <= 1'b0;
    end else if (prep_start) begin
      preparing <= 1'b1;
    end else if (prep_done) begin
      preparing <= 1'b0;
    end
  end

  // engines: contexts in cyclic order, entered once runnable, left at will
  logic [ENGINES-1:0] entered;
  logic [ENGINES-1:0] entered_skipped;
  logic [15:0] entered_count[ENGINES];
  logic [CONTEXTS-1:0] finished[ENGINES];
  logic [ENGINES-1:0] runnable;
  logic [ENGINES-1:0] leaving;

  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      runnable[e] = ctx_allocated[eng_ctx[e]]
          && (ctx_run[eng_ctx[e]].triggered || ctx_run[eng_ctx[e]].skipped)
          && !finished[e][eng_ctx[e]];
      leaving[e] = entered[e] && leave_request[e];
      eng_busy[e] = entered[e] && !entered_skipped[e] && busy_request[e];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < ENGINES; e++) begin
        eng_ctx[e] <= '0;
        entered[e] <= 1'b0;
        entered_skipped[e] <= 1'b0;
        entered_count[e] <= '0;
        finished[e] <= '0;
      end
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        for (int c = 0; c < CONTEXTS; c++) begin
          if (!ctx_allocated[c]) begin
            finished[e][c] <= 1'b0;
          end
        end
        if (leaving[e]) begin
          finished[e][eng_ctx[e]] <= 1'b1;
          eng_ctx[e] <= eng_ctx[e] + 1'b1;
          entered[e] <= 1'b0;
        end else if (!entered[e] && runnable[e]) begin
          entered[e] <= 1'b1;
          entered_skipped[e] <= ctx_run[eng_ctx[e]].skipped;
          entered_count[e] <= ctx_run[eng_ctx[e]].trigger_count;
        end
      end
    end
  end

  // hbf_out: releases in allocation order, once every engine has left
  ctx_t release_next;
  logic release_ready;

  always_comb begin
    release_ready = 1'b1;
    for (int e = 0; e < ENGINES; e++) begin
      release_ready = release_ready && finished[e][release_next];
    end
  end

  assign release_valid = release_request && release_ready;
  assign release_ctx   = release_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_next <= '0;
    end else if (release_valid) begin
      release_next <= release_next + 1'b1;
    end
  end

  // reference model of allocation, binding and skipping
  logic trigger;
  logic staged;
  logic table_valid;
  logic [CONTEXTS-1:0] model_allocated;
  logic [CONTEXTS-1:0] model_bound;
  logic [CONTEXTS-1:0] model_skipped;
  logic [CONTEXTS-1:0] model_prep_owed;
  logic [CONTEXTS-1:0] model_prep_seen;
  logic [15:0] model_count[CONTEXTS];
  ctx_t model_next;
  logic model_waiting;
  ctx_t model_waiting_ctx;
  ctx_t model_newest;
  logic model_newest_live;
  ctx_t model_prep_next;
  ctx_t model_prep_ctx;
  logic [ENGINES-1:0] model_started;
  ctx_t model_eng_prev[ENGINES];
  logic [31:0] model_triggers;
  logic [31:0] model_skips;
  logic model_free;
  logic model_alloc;
  logic model_pending;
  logic model_bind;
  ctx_t model_bind_ctx;
  logic model_skip;
  logic model_hold;

  assign trigger = evt_start && enable;
  assign staged = seq_status[18];
  assign table_valid = seq_status[16];

  assign model_free = !model_allocated[model_next] && model_prep_seen[model_next];
  assign model_alloc = enable && staged && model_free && !model_waiting;
  assign model_pending = model_newest_live && !(&model_started);
  assign model_bind = trigger && (model_waiting || model_alloc);
  assign model_bind_ctx = model_waiting ? model_waiting_ctx : model_next;
  // The hold-off decision is taken from the sequencer, whose figures and
  // trigger times are free here, so the allocator is proved for any outcome
  // of the hold-off. The simulations check the decision against the model.
  assign model_hold = u_seq.hold_skip;
  assign model_skip = trigger && (model_pending || model_hold || !model_bind);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_allocated <= '0;
      model_bound <= '0;
      model_skipped <= '0;
      model_prep_owed <= '0;
      model_prep_seen <= '1;
      model_next <= '0;
      model_waiting <= 1'b0;
      model_waiting_ctx <= '0;
      model_newest <= '0;
      model_newest_live <= 1'b0;
      model_prep_next <= '0;
      model_prep_ctx <= '0;
      model_triggers <= '0;
      model_skips <= '0;
      for (int c = 0; c < CONTEXTS; c++) begin
        model_count[c] <= '0;
      end
    end else begin
      // release
      if (release_valid) begin
        model_allocated[release_ctx] <= 1'b0;
        model_bound[release_ctx] <= 1'b0;
        model_skipped[release_ctx] <= 1'b0;
        if (model_newest_live && model_newest == release_ctx) begin
          model_newest_live <= 1'b0;
        end
      end

      // allocation
      if (model_alloc) begin
        model_allocated[model_next] <= 1'b1;
        model_prep_owed[model_next] <= 1'b1;
        model_prep_seen[model_next] <= 1'b0;
        model_next <= model_next + 1'b1;
      end

      // preparation in allocation order
      if (prep_done) begin
        model_prep_seen[model_prep_ctx] <= 1'b1;
      end
      if (prep_start) begin
        model_prep_owed[model_prep_next] <= 1'b0;
        model_prep_ctx <= model_prep_next;
        model_prep_next <= model_prep_next + 1'b1;
      end

      // trigger
      if (trigger) begin
        model_triggers <= model_triggers + 32'd1;
      end
      if (model_skip) begin
        model_skips <= model_skips + 32'd1;
      end
      if (model_bind) begin
        model_bound[model_bind_ctx] <= 1'b1;
        model_skipped[model_bind_ctx] <= model_pending || model_hold;
        model_count[model_bind_ctx] <= model_triggers[15:0];
        model_newest <= model_bind_ctx;
        model_newest_live <= 1'b1;
        model_waiting <= 1'b0;
      end else if (model_alloc) begin
        model_bound[model_next] <= 1'b0;
        model_skipped[model_next] <= 1'b0;
        model_waiting <= 1'b1;
        model_waiting_ctx <= model_next;
      end
    end
  end

  // engines that have started the newest context, observed up to the
  // previous cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_started <= '0;
      for (int e = 0; e < ENGINES; e++) begin
        model_eng_prev[e] <= '0;
      end
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        model_eng_prev[e] <= eng_ctx[e];
        if (model_bind) begin
          model_started[e] <= 1'b0;
        end else if ((eng_ctx[e] == model_newest && eng_busy[e])
            || (model_eng_prev[e] == model_newest && eng_ctx[e] != model_newest)) begin
          model_started[e] <= 1'b1;
        end
      end
    end
  end

  // reference model of the sequence pointer and the table swap
  logic model_checking;
  logic model_swap_pending;
  logic model_table_valid;
  logic [SEQ_LEN_W-1:0] model_length;
  logic [SEQ_LEN_W-1:0] model_pending_length;
  logic [ENTRY_W-1:0] model_pointer;
  logic [SEQ_ENTRIES-1:0] model_first_active;
  logic [SEQ_ENTRIES-1:0] model_first_shadow;
  logic [ENTRY_W-1:0] model_entry[CONTEXTS];
  logic [CONTEXTS-1:0] model_new_table;
  logic model_swap_done;
  logic [31:0] model_swap_trigger;
  logic model_flip_here;
  logic model_consume;
  logic [ENTRY_W-1:0] model_take;

  function automatic logic [ENTRY_W-1:0] entry_after(input logic [ENTRY_W-1:0] entry,
                                                     input logic [SEQ_LEN_W-1:0] length);
    if (SEQ_LEN_W'(entry) + SEQ_LEN_W'(1) >= length) begin
      return '0;
    end
    return entry + 1'b1;
  endfunction

  assign model_flip_here = model_swap_pending
      && (!model_table_valid || model_first_active[model_pointer]);
  assign model_consume = trigger && !model_bind && (model_table_valid || model_swap_pending);
  assign model_take = model_flip_here ? '0 : model_pointer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_checking <= 1'b0;
      model_swap_pending <= 1'b0;
      model_table_valid <= 1'b0;
      model_length <= '0;
      model_pending_length <= '0;
      model_pointer <= '0;
      model_first_active <= '0;
      model_first_shadow <= '0;
      model_new_table <= '0;
      model_swap_done <= 1'b0;
      model_swap_trigger <= '0;
      for (int c = 0; c < CONTEXTS; c++) begin
        model_entry[c] <= '0;
      end
    end else begin
      model_swap_done <= 1'b0;

      // request and check
      if (swap_request && !model_checking && !model_swap_pending) begin
        model_checking <= 1'b1;
        model_pending_length <= seq_len;
      end
      if (check_done) begin
        model_checking <= 1'b0;
        model_swap_pending <= check_accepted;
      end

      // shadow copy of frame_first
      if (evt_we && write_addr[EVENT_WORD_W-1:0] == '0) begin
        model_first_shadow[write_addr[EVT_ADDR_W-1:EVENT_WORD_W]] <= write_frame_first;
      end

      // an allocation or a skipped trigger takes the entry at the pointer
      if (model_alloc || model_consume) begin
        if (model_flip_here) begin
          model_first_active <= model_first_shadow;
          model_first_shadow <= model_first_active;
          model_length <= model_pending_length;
          model_table_valid <= 1'b1;
          model_swap_pending <= 1'b0;
          model_pointer <= entry_after('0, model_pending_length);
        end else begin
          model_pointer <= entry_after(model_pointer, model_length);
        end
      end
      if (model_alloc) begin
        model_entry[model_next] <= model_take;
      end

      // first trigger of the new table
      if (release_valid) begin
        model_new_table[release_ctx] <= 1'b0;
      end
      if (model_alloc) begin
        model_new_table[model_next] <= model_flip_here;
      end
      if (model_bind) begin
        if (model_waiting ? model_new_table[model_waiting_ctx] : model_flip_here) begin
          model_swap_done <= 1'b1;
          model_swap_trigger <= model_triggers;
        end
      end else if (model_consume && model_flip_here) begin
        model_swap_done <= 1'b1;
        model_swap_trigger <= model_triggers;
      end
    end
  end

  logic [CONTEXTS-1:0] entry_ok;
  logic table_ok;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      entry_ok[c] = !model_allocated[c] || ctx_run[c].seq_index == model_entry[c];
    end
    table_ok = seq_status[SEQ_LEN_W-1:0] == model_length
        && seq_status[8+:ENTRY_W] == model_pointer && seq_status[16] == model_table_valid
        && swap_status[0] == model_checking && swap_status[1] == model_swap_pending;
  end

  // observations one cycle back
  logic skip_seen;
  logic released;
  ctx_t released_ctx;
  logic [CONTEXTS-1:0] allocated_prev;
  ctx_t next_prev;
  ctx_t design_next;

  assign design_next = ctx_state[16+:CTX_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skip_seen <= 1'b0;
      released <= 1'b0;
      released_ctx <= '0;
      allocated_prev <= '0;
      next_prev <= '0;
    end else begin
      skip_seen <= model_skip;
      released <= release_valid;
      released_ctx <= release_ctx;
      allocated_prev <= ctx_allocated;
      next_prev <= design_next;
    end
  end

  // SKIP_COUNT is sampled in the cycle after the address handshake
  logic read_fire;
  logic [31:0] read_expect;

  assign read_fire = bus.arvalid && bus.arready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_expect <= '0;
    end else if (read_fire) begin
      read_expect <= model_skips;
    end
  end

  // cycles in which the next context could be allocated but for staging
  logic [WAIT_W-1:0] alloc_wait;
  logic alloc_eligible;

  assign alloc_eligible = enable && table_valid && model_free && !model_waiting
      && !trigger && !(check_done && check_accepted);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_wait <= '0;
    end else if (alloc_eligible && !model_alloc) begin
      if (alloc_wait != WAIT_W'(ALLOC_WAIT_LIMIT + 1)) begin
        alloc_wait <= alloc_wait + 1'b1;
      end
    end else begin
      alloc_wait <= '0;
    end
  end

  // context and engine state as the debug registers show it
  logic state_ok;
  logic [ENGINES-1:0] started_ok;

  always_comb begin
    state_ok = ctx_state[18+:CTX_W] == model_newest && ctx_state[20] == model_newest_live
        && ctx_state[21] == model_waiting && ctx_state[22] == model_pending
        && ctx_state[24+:CTX_W] == model_prep_next;
    for (int e = 0; e < ENGINES; e++) begin
      started_ok[e] = engine_state[4*e+2] == model_started[e];
    end
  end

  // per-context and per-engine checks
  logic [CONTEXTS-1:0] bound_ok;
  logic [CONTEXTS-1:0] skip_flag_ok;
  logic [ENGINES-1:0] engine_ok;
  logic [CONTEXTS-1:0] rising;
  logic alloc_free_ok;
  logic prep_ok;

  assign rising = ctx_allocated & ~allocated_prev;

  always_comb begin
    for (int c = 0; c < CONTEXTS; c++) begin
      bound_ok[c] = ctx_run[c].triggered == model_bound[c]
          && (!model_bound[c] || ctx_run[c].trigger_count == model_count[c]);
      skip_flag_ok[c] = ctx_run[c].skipped == model_skipped[c];
    end
    for (int e = 0; e < ENGINES; e++) begin
      engine_ok[e] = !entered[e]
          || (ctx_allocated[eng_ctx[e]] && ctx_run[eng_ctx[e]].triggered
          && ctx_run[eng_ctx[e]].trigger_count == entered_count[e]);
    end
    if (design_next == next_prev) begin
      alloc_free_ok = rising == '0;
    end else begin
      alloc_free_ok = design_next == next_prev + 1'b1 && !allocated_prev[next_prev]
          && rising == (CONTEXTS'(1) << next_prev);
    end
    prep_ok = prep_valid == model_prep_owed[model_prep_next]
        && (!prep_valid || prep_ctx == model_prep_next);
  end

`ifdef FORMAL
  // power-up
  logic powered = 1'b0;

  always_ff @(posedge clk) begin
    powered <= 1'b1;
  end

  always_comb begin
    assume (powered || !rst_n);
  end

  // one-expression forms for the proofs, one group per run; the induction
  // runs also compare the state that no port shows with the reference model
  // by name, because the port-level equalities alone are not inductive
  always_ff @(posedge clk) begin
    if (rst_n && powered) begin
`ifdef HBF_CTL_OWN
      assert (ctx_allocated == model_allocated);
      assert (design_next == model_next);
      assert (alloc_free_ok);
      assert (bound_ok == '1);
      assert (!release_valid || ctx_allocated[release_ctx]);
      assert (!released || !ctx_allocated[released_ctx]);
      assert (engine_ok == '1);
`endif
`ifdef HBF_CTL_INDUCTION
      assert (ctx_allocated == model_allocated);
      assert (design_next == model_next);
      assert (ctx_state[21] == model_waiting);
      assert (!model_waiting || u_seq.waiting_ctx == model_waiting_ctx);
      assert (u_seq.prep_pending == model_prep_owed);
      assert (u_seq.prep_busy == ~model_prep_seen);
      assert (u_seq.prep_run_ctx == model_prep_ctx);
      assert (u_seq.prep_ptr == model_prep_next);
`endif
`ifdef HBF_CTL_PREP
      assert (prep_ok);
`endif
`ifdef HBF_CTL_TRIGGER
      assert (state_ok);
      assert (started_ok == '1);
      for (int e = 0; e < ENGINES; e++) begin
        assert (u_seq.eng_ctx_prev[e] == model_eng_prev[e]);
      end
      assert (bound_ok == '1);
      assert (skip_flag_ok == '1);
      assert (skipped == skip_seen);
      assert (trigger_count == model_triggers);
      assert (u_regs.skip_count + 32'(skipped) == model_skips);
      assert (!u_regs.rd_ram);
      assert (!u_regs.rd_stage || (u_regs.rd_addr == REG_SKIP_COUNT[AXIL_ADDR_W-1:2]
          && u_regs.skip_count == read_expect));
      assert (!bus.rvalid || bus.rdata == read_expect);
`endif
`ifdef HBF_CTL_ENTRY
      assert (u_seq.frame_first[u_seq.active_bank] == model_first_active);
      assert (u_seq.frame_first[!u_seq.active_bank] == model_first_shadow);
      assert (u_seq.pending_len == model_pending_length);
      assert (u_seq.swap_first == model_new_table);
      assert (2'(u_seq.swap_state) != 2'd3);
      assert (checking == (model_checking && !check_start));
      assert (!(u_seq.staging || u_seq.staged_valid) || (u_seq.stage_entry == model_take
          && u_seq.stage_flip == model_flip_here));
      assert (table_ok);
      assert (entry_ok == '1);
      assert (swap_done == model_swap_done);
      assert (trigger_count == model_triggers);
      assert (swap_trigger == model_swap_trigger);
`endif
`ifdef HBF_CTL_PROGRESS
      assert (alloc_wait <= WAIT_W'(ALLOC_WAIT_LIMIT));
`endif
    end
  end
`else
  // concurrent forms for simulation
  a_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_allocated == model_allocated);

  a_next :
  assert property (@(posedge clk) disable iff (!rst_n) design_next == model_next);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_free_ok);

  a_bound_once :
  assert property (@(posedge clk) disable iff (!rst_n) bound_ok == '1);

  a_release_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> ctx_allocated[release_ctx]);

  a_seen_free :
  assert property (@(posedge clk) disable iff (!rst_n) released |-> !ctx_allocated[released_ctx]);

  a_engine_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) engine_ok == '1);

  a_ctx_state :
  assert property (@(posedge clk) disable iff (!rst_n) state_ok);

  a_engine_started :
  assert property (@(posedge clk) disable iff (!rst_n) started_ok == '1);

  a_trigger_count :
  assert property (@(posedge clk) disable iff (!rst_n) trigger_count == model_triggers);

  a_skip_count :
  assert property (@(posedge clk) disable iff (!rst_n) bus.rvalid |-> bus.rdata == read_expect);

  a_prep_order :
  assert property (@(posedge clk) disable iff (!rst_n) prep_ok);

  a_skip_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) model_skip |=> skipped);

  a_skip_only :
  assert property (@(posedge clk) disable iff (!rst_n) skipped |-> skip_seen);

  a_skip_flag :
  assert property (@(posedge clk) disable iff (!rst_n) skip_flag_ok == '1);

  a_table_state :
  assert property (@(posedge clk) disable iff (!rst_n) table_ok);

  a_entry_order :
  assert property (@(posedge clk) disable iff (!rst_n) entry_ok == '1);

  a_swap_done :
  assert property (@(posedge clk) disable iff (!rst_n) swap_done == model_swap_done);

  a_swap_trigger :
  assert property (@(posedge clk) disable iff (!rst_n) swap_trigger == model_swap_trigger);

  a_alloc_progress :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_wait <= WAIT_W'(ALLOC_WAIT_LIMIT));
`endif

endmodule
