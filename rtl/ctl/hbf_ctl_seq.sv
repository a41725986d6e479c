module hbf_ctl_seq
  import hbf_pkg::*;
  import hbf_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic enable,
    input logic [CHANNELS-1:0] chan_mask,
    input logic [7:0] glb_loss_cycles,
    input logic [SEQ_LEN_W-1:0] seq_len,
    input logic swap_request,

    // shadow writes, for the frame_first copies
    input logic evt_we,
    input logic [EVT_ADDR_W-1:0] evt_waddr,
    input logic evt_frame_first,

    // staging read port, on either bank
    output logic stage_re,
    output logic stage_bank,
    output logic [EVT_ADDR_W-1:0] stage_raddr,
    input logic [31:0] bank_rdata[2],

    // figure table read for the staged entry
    output logic figure_re,
    output logic [FIGURE_ADDR_W-1:0] figure_raddr,
    input figure_t figure_rdata,

    // checker
    output logic check_start,
    output logic [SEQ_LEN_W-1:0] check_length,
    input logic check_busy,
    input logic check_done,
    input logic check_accepted,
    input logic [ENTRY_W-1:0] check_index,
    input check_reason_e check_reason,

    // triggers and port events
    input logic evt_start,
    input row_t evt_start_row,
    input logic [PORTS-1:0] evt_start_missing,
    input logic [PORTS-1:0] evt_start_realigned,
    input logic evt_data_end,
    input row_t evt_data_end_row,
    input logic [PORTS-1:0] evt_port_lost,
    input logic evt_core_trigger,

    // contexts
    output logic [CONTEXTS-1:0] ctx_allocated,
    output event_cfg_t ctx_cfg[CONTEXTS],
    output ctx_run_t ctx_run[CONTEXTS],
    output logic [7:0] loss_cycles,
    output logic [7:0] rejoin_cycles,
    output reach_t reach_rows,
    output logic prep_valid,
    output ctx_t prep_ctx,
    input logic prep_start,
    input logic prep_done,
    input ctx_t eng_ctx[ENGINES],
    input logic [ENGINES-1:0] eng_busy,
    input logic release_valid,
    input ctx_t release_ctx,

    // status
    output logic active_bank,
    output logic table_busy,
    output logic realigned,
    output logic port_missing,
    output logic skipped,
    output logic swap_refused,
    output logic swap_done,
    output logic [31:0] trigger_count,
    output logic [31:0] swap_trigger,
    output logic [31:0] seq_status,
    output logic [31:0] swap_status,
    output logic [31:0] ctx_state,
    output logic [31:0] engine_state,
    output logic [31:0] hold_delay
);

  typedef enum logic [1:0] {
    SWAP_IDLE = 2'd0,
    SWAP_CHECKING = 2'd1,
    SWAP_PENDING = 2'd2
  } swap_state_e;

  // swap and table state
  swap_state_e swap_state;
  swap_result_e swap_result;
  logic [ENTRY_W-1:0] swap_index;
  check_reason_e swap_reason;
  logic [SEQ_LEN_W-1:0] pending_len;
  logic [SEQ_LEN_W-1:0] active_len;
  logic table_valid;
  logic [SEQ_ENTRIES-1:0] frame_first[2];
  logic [ENTRY_W-1:0] seq_ptr;
  logic flip_here;
  logic can_stage;

  // staging
  logic staging;
  logic staged_valid;
  logic stage_flip;
  logic [ENTRY_W-1:0] stage_entry;
  logic [EVENT_WORD_W-1:0] issue_word;
  logic issue_done;
  logic ret_valid;
  logic [EVENT_WORD_W-1:0] ret_word;
  logic ret_bank;
  event_cfg_t staged_cfg;
  logic stage_kill;

  // contexts
  ctx_t next_ctx;
  ctx_t newest_ctx;
  logic newest_live;
  logic waiting_valid;
  ctx_t waiting_ctx;
  ctx_t prep_ptr;
  logic [CONTEXTS-1:0] prep_pending;
  logic [CONTEXTS-1:0] prep_busy;
  ctx_t prep_run_ctx;
  logic [CONTEXTS-1:0] swap_first;
  logic [7:0] newest_loss;
  logic [CHANGE_W-1:0] newest_change;
  logic newest_seen;
  logic [7:0] own_loss;
  logic [CHANGE_W-1:0] own_change;
  logic own_seen;
  logic [7:0] next_loss;
  logic [CHANGE_W-1:0] next_change;
  logic [7:0] loss_larger;
  logic [7:0] loss_term;
  logic [CHANGE_W-1:0] change_min;
  logic [CHANGE_W-1:0] change_half;
  logic [ENGINES-1:0] eng_started;
  ctx_t eng_ctx_prev[ENGINES];

  // per-cycle decisions
  logic trigger;
  logic alloc_ready;
  logic alloc_fire;
  logic bind_fire;
  ctx_t bind_ctx;
  logic bind_new_table;
  logic consume;
  logic pending_event;
  logic bind_invalid;
  logic [PORTS-1:0] port_unmasked;
  logic lost_unmasked;
  logic [SEQ_LEN_W-1:0] use_len;
  logic [ENTRY_W-1:0] ptr_after;
  logic [ENTRY_W-1:0] consume_ptr;
  logic flip_now;
  logic bind_skip;

  // hold-off figures of the staged and the waiting entry
  typedef logic signed [HOLD_W-1:0] hold_t;

  logic figure_ret;
  figure_t staged_fig;
  hold_t staged_margin;
  figure_t waiting_fig;
  hold_t waiting_margin;
  figure_t bind_fig;
  hold_t bind_margin;

  // hold-off state, in cycles after the last bound trigger
  logic [GAP_W-1:0] trigger_age;
  logic [GAP_W-1:0] bound_age;
  logic [GAP_W-1:0] gap;
  logic [FIGURE_W-1:0] delay;
  hold_t free_last;
  hold_t free_before;
  hold_t prep_ready;
  hold_t start_latest;
  hold_t ready_max;
  hold_t engine_term;
  hold_t prep_term;
  hold_t start_term;
  logic hold_skip;

  function automatic logic [ENTRY_W-1:0] wrap_next(input logic [ENTRY_W-1:0] entry,
                                                   input logic [SEQ_LEN_W-1:0] length);
    logic [SEQ_LEN_W-1:0] next;
    next = SEQ_LEN_W'(entry) + SEQ_LEN_W'(1);
    return (next >= length) ? '0 : next[ENTRY_W-1:0];
  endfunction

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      port_unmasked[p] = !(&chan_mask[p*LANES+:LANES]);
    end
  end

  assign lost_unmasked = |(evt_port_lost & port_unmasked);
  assign bind_invalid = (|evt_start_realigned) || (|(evt_start_missing & port_unmasked));

  assign flip_here = (swap_state == SWAP_PENDING) && (!table_valid || frame_first[active_bank][seq_ptr]);
  assign can_stage = table_valid || (swap_state == SWAP_PENDING);

  // triggers and allocation
  assign trigger = evt_start && enable;
  assign alloc_ready = enable && staged_valid && !ctx_allocated[next_ctx] && !prep_busy[next_ctx];
  assign alloc_fire = alloc_ready && !waiting_valid;
  assign pending_event = newest_live && !(&eng_started);
  assign bind_fire = trigger && (waiting_valid || alloc_fire);
  assign bind_ctx = waiting_valid ? waiting_ctx : next_ctx;
  assign bind_fig = waiting_valid ? waiting_fig : staged_fig;
  assign bind_margin = waiting_valid ? waiting_margin : staged_margin;
  assign hold_skip = (engine_term > hold_t'(bind_fig.headroom)) || (prep_term > bind_margin) ||
      (start_term > 0);
  assign bind_skip = pending_event || hold_skip;
  assign bind_new_table = waiting_valid ? swap_first[waiting_ctx] : stage_flip;
  assign consume = trigger && !bind_fire && can_stage;
  assign flip_now = (alloc_fire && stage_flip) || (consume && flip_here);
  assign use_len = flip_now ? pending_len : active_len;
  assign ptr_after = wrap_next(stage_entry, use_len);
  assign consume_ptr = flip_here ? wrap_next('0, pending_len) : wrap_next(seq_ptr, active_len);

  // restage on acceptance, because the staged entry was chosen before the new
  // table could take effect at the pointer
  assign stage_kill = consume || (check_done && check_accepted);

  // swap state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swap_state <= SWAP_IDLE;
      swap_result <= SWAP_NONE;
      swap_index <= '0;
      swap_reason <= REASON_NONE;
      pending_len <= '0;
      active_len <= '0;
      table_valid <= 1'b0;
      active_bank <= 1'b0;
      seq_ptr <= '0;
      check_start <= 1'b0;
      check_length <= '0;
      swap_refused <= 1'b0;
    end else begin
      check_start  <= 1'b0;
      swap_refused <= 1'b0;

      case (swap_state)
        SWAP_IDLE: begin
          if (swap_request) begin
            swap_state   <= SWAP_CHECKING;
            check_start  <= 1'b1;
            check_length <= seq_len;
            pending_len  <= seq_len;
          end
        end
        SWAP_CHECKING: begin
          if (check_done) begin
            swap_index  <= check_index;
            swap_reason <= check_reason;
            if (check_accepted) begin
              swap_state  <= SWAP_PENDING;
              swap_result <= SWAP_ACCEPTED;
            end else begin
              swap_state   <= SWAP_IDLE;
              swap_result  <= SWAP_REFUSED;
              swap_refused <= 1'b1;
            end
          end
        end
        default: ;
      endcase

      if (flip_now) begin
        swap_state  <= SWAP_IDLE;
        active_bank <= !active_bank;
        active_len  <= pending_len;
        table_valid <= 1'b1;
      end

      if (alloc_fire) begin
        seq_ptr <= ptr_after;
      end else if (consume) begin
        seq_ptr <= consume_ptr;
      end
    end
  end

  // frame_first copies of both banks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_first[0] <= '0;
      frame_first[1] <= '0;
    end else if (evt_we && evt_waddr[EVENT_WORD_W-1:0] == '0) begin
      frame_first[!active_bank][evt_waddr[EVT_ADDR_W-1:EVENT_WORD_W]] <= evt_frame_first;
    end
  end

  // staging copy of the next entry
  assign stage_re = staging && !issue_done && !stage_kill;
  assign stage_raddr = {stage_entry, issue_word};
  assign figure_re = stage_re && issue_word == '0;
  assign figure_raddr = {stage_bank, stage_entry};

  // The margin H - Q is formed while the remaining words are copied, so the
  // skip test at the trigger compares only.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      figure_ret <= 1'b0;
      staged_fig <= '0;
      staged_margin <= '0;
    end else begin
      figure_ret <= figure_re;
      if (figure_ret) begin
        staged_fig <= figure_rdata;
      end
      staged_margin <= hold_t'(staged_fig.headroom) - hold_t'(staged_fig.prep);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staging <= 1'b0;
      staged_valid <= 1'b0;
      stage_flip <= 1'b0;
      stage_bank <= 1'b0;
      stage_entry <= '0;
      issue_word <= '0;
      issue_done <= 1'b0;
      ret_valid <= 1'b0;
      ret_word <= '0;
      ret_bank <= 1'b0;
      staged_cfg <= '0;
    end else begin
      ret_valid <= stage_re;
      ret_word  <= issue_word;
      ret_bank  <= stage_bank;

      if (stage_kill || alloc_fire) begin
        staging <= 1'b0;
        staged_valid <= 1'b0;
        ret_valid <= 1'b0;
      end else if (!staging && !staged_valid && can_stage) begin
        staging <= 1'b1;
        stage_flip <= flip_here;
        stage_bank <= flip_here ? !active_bank : active_bank;
        stage_entry <= flip_here ? '0 : seq_ptr;
        issue_word <= '0;
        issue_done <= 1'b0;
      end else if (staging) begin
        if (stage_re) begin
          issue_word <= issue_word + 1'b1;
          issue_done <= (issue_word == EVENT_WORD_W'(EVENT_USED_WORDS - 1));
        end
        if (ret_valid) begin
          staged_cfg <= event_set_word(staged_cfg, ret_word, bank_rdata[ret_bank]);
          if (ret_word == EVENT_WORD_W'(EVENT_USED_WORDS - 1)) begin
            staging <= 1'b0;
            staged_valid <= 1'b1;
          end
        end
      end
    end
  end

  // contexts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_allocated <= '0;
      next_ctx <= '0;
      newest_ctx <= '0;
      newest_live <= 1'b0;
      waiting_valid <= 1'b0;
      waiting_ctx <= '0;
      waiting_fig <= '0;
      waiting_margin <= '0;
      prep_ptr <= '0;
      prep_pending <= '0;
      prep_busy <= '0;
      prep_run_ctx <= '0;
      swap_first <= '0;
      newest_loss <= '0;
      newest_change <= '0;
      newest_seen <= 1'b0;
      reach_rows <= REACH_NONE;
      trigger_count <= '0;
      swap_trigger <= '0;
      skipped <= 1'b0;
      swap_done <= 1'b0;
      realigned <= 1'b0;
      port_missing <= 1'b0;
      for (int c = 0; c < CONTEXTS; c++) begin
        ctx_cfg[c] <= '0;
        ctx_run[c] <= '0;
      end
    end else begin
      skipped <= 1'b0;
      swap_done <= 1'b0;
      realigned <= trigger && (|evt_start_realigned);
      port_missing <= trigger && (|(evt_start_missing & port_unmasked));

      // A skipped event can be released before hbf_geom has prepared it. Its
      // preparation still runs, so the context is not allocated again before
      // prep_done, because hbf_geom reads ctx_cfg until then.
      if (release_valid) begin
        ctx_allocated[release_ctx] <= 1'b0;
        swap_first[release_ctx] <= 1'b0;
        ctx_run[release_ctx] <= '0;
        if (newest_live && release_ctx == newest_ctx) begin
          newest_live <= 1'b0;
        end
      end

      // allocate
      if (alloc_fire) begin
        ctx_allocated[next_ctx] <= 1'b1;
        ctx_cfg[next_ctx] <= staged_cfg;
        ctx_run[next_ctx] <= '0;
        ctx_run[next_ctx].seq_index <= stage_entry;
        prep_pending[next_ctx] <= 1'b1;
        prep_busy[next_ctx] <= 1'b1;
        swap_first[next_ctx] <= stage_flip;
        next_ctx <= next_ctx + 1'b1;
        waiting_valid <= 1'b1;
        waiting_ctx <= next_ctx;
        waiting_fig <= staged_fig;
        waiting_margin <= staged_margin;
      end

      // preparation handshake
      if (prep_done) begin
        prep_busy[prep_run_ctx] <= 1'b0;
      end
      if (prep_start && prep_valid) begin
        prep_pending[prep_ptr] <= 1'b0;
        prep_ptr <= prep_ptr + 1'b1;
        prep_run_ctx <= prep_ptr;
      end

      // end of the newest event
      if (newest_live && !ctx_run[newest_ctx].end_valid && (evt_data_end || trigger)) begin
        ctx_run[newest_ctx].end_valid <= 1'b1;
        ctx_run[newest_ctx].end_row   <= evt_data_end ? evt_data_end_row : evt_start_row;
      end
      if (newest_live && lost_unmasked) begin
        ctx_run[newest_ctx].invalid <= 1'b1;
      end

      // trigger
      if (trigger) begin
        trigger_count <= trigger_count + 32'd1;
      end
      if (bind_fire) begin
        ctx_run[bind_ctx].triggered <= 1'b1;
        ctx_run[bind_ctx].skipped <= bind_skip;
        ctx_run[bind_ctx].base <= evt_start_row;
        ctx_run[bind_ctx].invalid <= bind_invalid;
        ctx_run[bind_ctx].trigger_count <= trigger_count[15:0];
        newest_ctx <= bind_ctx;
        newest_live <= 1'b1;
        newest_seen <= 1'b1;
        newest_loss <= waiting_valid ? ctx_cfg[waiting_ctx].loss_cycles : staged_cfg.loss_cycles;
        newest_change <= bind_fig.change;
        reach_rows <= bind_skip ? '0 : bind_fig.reach;
        waiting_valid <= 1'b0;
        skipped <= bind_skip;
        if (bind_new_table) begin
          swap_done <= 1'b1;
          swap_trigger <= trigger_count;
        end
      end else if (trigger) begin
        skipped <= 1'b1;
        if (consume) begin
          reach_rows <= '0;
        end
        if (consume && staged_valid) begin
          newest_loss <= staged_cfg.loss_cycles;
          newest_change <= staged_fig.change;
          newest_seen <= 1'b1;
        end
        if (consume && flip_here) begin
          swap_done <= 1'b1;
          swap_trigger <= trigger_count;
        end
      end
    end
  end

  assign prep_valid = prep_pending[prep_ptr];
  assign prep_ctx = prep_ptr;
  assign loss_cycles = newest_seen ? newest_loss : glb_loss_cycles;

  // rejoin timeout, with the value a bind would take now
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_loss <= '0;
      own_change <= '0;
      own_seen <= 1'b0;
      next_loss <= '0;
      next_change <= '0;
      rejoin_cycles <= '0;
    end else begin
      own_loss <= loss_cycles;
      own_change <= newest_change;
      own_seen <= newest_seen;
      if (waiting_valid) begin
        next_loss <= ctx_cfg[waiting_ctx].loss_cycles;
        next_change <= waiting_fig.change;
      end else if (staged_valid) begin
        next_loss <= staged_cfg.loss_cycles;
        next_change <= staged_fig.change;
      end else if (!can_stage) begin
        next_loss <= '0;
      end
      if (!own_seen) begin
        rejoin_cycles <= loss_larger;
      end else begin
        rejoin_cycles <= (change_half < CHANGE_W'(loss_term)) ? change_half[7:0] : loss_term;
      end
    end
  end

  // a zero loss_cycles turns the timeout off, so it counts as longer than
  // any other and stands as 255, the limit of the result
  assign loss_larger = (next_loss > own_loss) ? next_loss : own_loss;
  assign loss_term = (own_loss == '0 || next_loss == '0) ? '1 : loss_larger;
  assign change_min = (next_change < own_change) ? next_change : own_change;
  assign change_half = (change_min - 1'b1) >> 1;

  assign table_busy = (swap_state != SWAP_IDLE) || check_busy;

  // engine progress against the newest context
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eng_started <= '0;
      for (int e = 0; e < ENGINES; e++) begin
        eng_ctx_prev[e] <= '0;
      end
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        eng_ctx_prev[e] <= eng_ctx[e];
        if (bind_fire) begin
          eng_started[e] <= 1'b0;
        end else if ((eng_ctx[e] == newest_ctx && eng_busy[e])
            || (eng_ctx_prev[e] == newest_ctx && eng_ctx[e] != newest_ctx)) begin
          eng_started[e] <= 1'b1;
        end
      end
    end
  end

  // trigger ages, saturating
  function automatic logic [GAP_W-1:0] age_step(input logic [GAP_W-1:0] age);
    return (age == '1) ? age : age + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trigger_age <= '1;
      bound_age <= '1;
      gap <= '1;
    end else begin
      trigger_age <= evt_core_trigger ? GAP_W'(1) : age_step(trigger_age);
      bound_age <= (bind_fire && !bind_skip) ? age_step(trigger_age) : age_step(bound_age);
      if (evt_core_trigger) begin
        gap <= bound_age;
      end
    end
  end

  // terms of the skip test, ready two cycles after the gap or the state moves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_max <= '0;
      engine_term <= '0;
      prep_term <= '0;
      start_term <= '0;
    end else begin
      ready_max <= (free_before > prep_ready) ? free_before : prep_ready;
      engine_term <= free_last - hold_t'(gap);
      prep_term <= ready_max - hold_t'(gap);
      start_term <= start_latest - hold_t'(gap);
    end
  end

  // state update, three cycles after every trigger
  // the limit lies below the saturated gap, so a skip after a long pause
  // never holds off the triggers that follow
  localparam hold_t SKIP_LIMIT = hold_t'(1 << 25);

  // the next context waits at most ALLOC_CYCLES after an event start, and a
  // preparation that begins SEEN_CYCLES after it sees the skipped flag
  localparam hold_t ALLOC_CYCLES = hold_t'(18);
  localparam hold_t SEEN_CYCLES = hold_t'(-31);
  localparam hold_t SKIP_PREP_CYCLES = hold_t'(35);

  logic [2:0] update_stage;
  logic update_skip;
  figure_t update_fig;
  hold_t update_gap;
  hold_t engine_value;
  hold_t prep_value;
  hold_t change_end;
  hold_t skip_ready;
  hold_t start_lag;
  hold_t skip_full;
  hold_t skip_late;
  hold_t skip_short;
  hold_t skip_edge;
  hold_t alloc_floor;
  hold_t delay_next;
  hold_t free_skip;
  logic unused_figures;

  // the headroom of a bound event is read by the bound checker only, and the
  // reach goes to the ingress straight from the trigger
  assign unused_figures = ^{update_fig.headroom, update_fig.reach};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_stage <= '0;
    end else begin
      update_stage <= {update_stage[1:0], trigger};
    end

    // every trigger updates the state, whether or not it finds a context
    if (trigger) begin
      update_skip <= bind_skip || !bind_fire;
      update_fig <= bind_fig;
      update_gap <= hold_t'(gap);
      start_lag <= hold_t'(trigger_age);
      engine_value <= engine_term;
      prep_value <= prep_term + hold_t'(bind_fig.prep);
    end

    if (update_stage[0]) begin
      change_end <= update_gap + hold_t'(update_fig.change);
      skip_full <= ready_max + hold_t'(update_fig.prep);
      skip_short <= ready_max + SKIP_PREP_CYCLES;
      skip_edge <= update_gap + start_lag + SEEN_CYCLES;
      skip_late <= update_gap + start_lag + SEEN_CYCLES + hold_t'(update_fig.prep);
      alloc_floor <= (update_skip ? update_gap : '0) + start_lag + ALLOC_CYCLES;
      delay_next <= (engine_value > prep_value) ? engine_value : prep_value;
    end

    // a skipped preparation costs its full term only if it can have begun
    // before the skipped flag reached hbf_geom
    if (update_stage[1]) begin
      if (free_last > change_end) free_skip <= free_last;
      else free_skip <= (change_end > SKIP_LIMIT) ? SKIP_LIMIT : change_end;
      if (delay_next < 0) delay_next <= '0;
      if (ready_max <= skip_edge) skip_ready <= skip_full;
      else skip_ready <= (skip_late > skip_short) ? skip_late : skip_short;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay <= '0;
      free_last <= '0;
      free_before <= '0;
      prep_ready <= '0;
      start_latest <= '0;
    end else if (update_stage[2]) begin
      if (update_skip) begin
        free_before <= free_last;
        free_last <= free_skip;
        if (skip_ready < alloc_floor) begin
          prep_ready <= (alloc_floor > SKIP_LIMIT) ? SKIP_LIMIT : alloc_floor;
        end else begin
          prep_ready <= (skip_ready > SKIP_LIMIT) ? SKIP_LIMIT : skip_ready;
        end
        start_latest <= free_skip;
      end else begin
        delay <= FIGURE_W'(delay_next);
        free_before <= engine_value;
        free_last <= delay_next + hold_t'(update_fig.engine);
        prep_ready <= (prep_value > alloc_floor) ? prep_value : alloc_floor;
        start_latest <= delay_next + hold_t'(update_fig.change);
      end
    end
  end

  assign hold_delay = 32'(delay);

  // debug views
  always_comb begin
    seq_status = '0;
    seq_status[SEQ_LEN_W-1:0] = active_len;
    seq_status[8+:ENTRY_W] = seq_ptr;
    seq_status[16] = table_valid;
    seq_status[17] = active_bank;
    seq_status[18] = staged_valid;

    swap_status = '0;
    swap_status[0] = (swap_state == SWAP_CHECKING);
    swap_status[1] = (swap_state == SWAP_PENDING);
    swap_status[5:4] = swap_result;
    swap_status[8+:ENTRY_W] = swap_index;
    swap_status[19:16] = swap_reason;

    ctx_state = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_state[4*c]   = ctx_allocated[c];
      ctx_state[4*c+1] = ctx_run[c].triggered;
      ctx_state[4*c+2] = ctx_run[c].skipped;
      ctx_state[4*c+3] = ctx_run[c].invalid;
    end
    ctx_state[16+:CTX_W] = next_ctx;
    ctx_state[18+:CTX_W] = newest_ctx;
    ctx_state[20] = newest_live;
    ctx_state[21] = waiting_valid;
    ctx_state[22] = pending_event;
    ctx_state[24+:CTX_W] = prep_ptr;
    ctx_state[26] = prep_valid;

    engine_state = '0;
    for (int e = 0; e < ENGINES; e++) begin
      engine_state[4*e+:CTX_W] = eng_ctx[e];
      engine_state[4*e+2] = eng_started[e];
      engine_state[4*e+3] = eng_busy[e];
    end
  end

endmodule
