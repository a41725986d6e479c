module hbf_tb_ingress;

  timeunit 1ps; timeprecision 1ps;

  import hbf_pkg::*;

  localparam int unsigned CORE_HALF = 1502;
  localparam int unsigned SUPER = 65;
  localparam int unsigned GATHER = 16;
  localparam sample_t PATTERN_WORD = 14'h1a5c;
  localparam int unsigned POWER_UP_FRAMES = 4;
  localparam int unsigned CORE_KHZ = 333000;
  localparam int unsigned FAST = 25000;
  localparam int unsigned SLOW = 100000;

  localparam int unsigned QUIET = 0;
  localparam int unsigned LOSSY = 1;
  localparam int unsigned SKIP = 2;

  typedef struct {
    int signed base;
    logic [PORTS-1:0] missing;
    logic [PORTS-1:0] realigned;
  } start_t;

  typedef struct {
    int unsigned event_index;
    int unsigned port;
    int signed first_missing;
  } dropout_t;

  typedef struct {
    int unsigned event_index;
    int unsigned port;
    int signed first_missing;
    int unsigned count;
  } slip_t;

  // one sequence entry as the sequencer binds it
  typedef struct {
    int unsigned loss;
    int unsigned reach;
    int unsigned rate_khz;
  } entry_t;

  typedef struct {
    int signed mark;
    logic [PORTS-1:0] missing;
    logic [PORTS-1:0] realigned;
    int unsigned disturbed[PORTS];
  } trigger_t;

  logic clk;
  logic rst_n;
  logic [PORTS-1:0] afe_clk;
  logic [PORTS-1:0] afe_rst_n;
  logic [PORTS-1:0][LANES-1:0][SAMPLE_W-1:0] afe_data;
  logic tx_trigger;

  hbf_ctl_if ctl ();
  hbf_evt_if evt ();
  hbf_row_if row ();

  hbf_ingress #(
      .SYNC_STAGES(2)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .afe_clk   (afe_clk),
      .afe_rst_n (afe_rst_n),
      .afe_data  (afe_data),
      .tx_trigger(tx_trigger),
      .ctl       (ctl.ingress),
      .evt       (evt.ingress),
      .row       (row.ingress)
  );

  int unsigned seed;
  int unsigned period;
  int unsigned skew[PORTS];
  bit adc_running;
  bit port_stopped[PORTS];
  int signed adc_index;
  event adc_rise;
  event adc_fall;
  int unsigned core_cycle;
  int unsigned pattern_source;
  int signed glitch_port;
  int signed glitch_index;

  sample_t offset[CHANNELS];
  sample_t [CHANNELS-1:0] stored_rows[int];
  int signed rows_taken;
  start_t starts[$];
  trigger_t triggers[$];
  int signed data_ends[$];
  int unsigned lost_count[PORTS];
  int unsigned pattern_errors[CHANNELS];
  int unsigned checked_samples;
  int unsigned checked_events;
  entry_t plan[$];
  dropout_t dropouts[$];
  slip_t slips[$];
  bit hold_takes;
  int signed slow_index;
  int unsigned slow_period;
  int unsigned start_cycle;
  int unsigned lost_cycle[PORTS];

  // adc sample of a channel, never near zero so that a zeroed port stands out
  function automatic sample_t adc_value(input int unsigned port, input int unsigned lane,
                                        input int signed index);
    int unsigned mix;
    case (pattern_source)
      1: return sample_t'(index + int'(lane * 3 + port * 50));
      2: return (index % 2 != 0) ? ~PATTERN_WORD : PATTERN_WORD;
      3: return PATTERN_WORD;
      default: ;
    endcase
    mix = (index * 32'h9E3779B1) ^ ((port * LANES + lane) * 32'h85EBCA77) ^ seed;
    mix = mix ^ (mix >> 13);
    return sample_t'(1000 + int'(mix % 6000));
  endfunction

  function automatic sample_t processed(input int unsigned port, input int unsigned lane,
                                        input int signed index);
    int unsigned ch;
    int signed   value;
    ch = port * LANES + lane;
    if (ctl.chan_mask[ch]) return '0;
    value = int'(adc_value(port, lane, index)) - int'(offset[ch]);
    if (value > 8191) value = 8191;
    if (value < -8192) value = -8192;
    return sample_t'(value);
  endfunction

  // clocks
  initial begin
    clk = 1'b0;
    forever #(CORE_HALF) clk = ~clk;
  end

  always @(posedge clk) core_cycle++;

  initial begin
    adc_index = 0;
    forever begin
      wait (adc_running);
      adc_index++;
      if (adc_index == slow_index) period = slow_period;
      ->adc_rise;
      #(period / 2);
      ->adc_fall;
      for (int p = 0; p < PORTS; p++) begin
        for (int l = 0; l < LANES; l++) begin
          afe_data[p][l] = adc_value(p, l, adc_index + 1);
        end
      end
      if (glitch_port >= 0 && glitch_index == adc_index + 1) begin
        afe_data[glitch_port][0] = afe_data[glitch_port][0] + 1'b1;
      end
      #(period - period / 2);
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_frame
    initial begin
      afe_clk[p] = 1'b0;
      forever begin
        @(adc_rise);
        if (!port_stopped[p]) begin
          fork
            begin
              #(skew[p]);
              afe_clk[p] = 1'b1;
              #(period / 2);
              afe_clk[p] = 1'b0;
            end
          join_none
        end
      end
    end
  end

  // the store side: take every super-frame
  always @(negedge clk) begin
    row.take <= !hold_takes && (core_cycle % SUPER == SUPER - 1);
  end

  always @(posedge clk) begin
    if (rst_n && row.take) begin
      if (row.count > 0 && int'(row.first_row) != rows_taken) begin
        $fatal(1, "batch starts at row %0d, expected %0d", row.first_row, rows_taken);
      end
      for (int i = 0; i < int'(row.count); i++) begin
        sample_t [CHANNELS-1:0] one;
        for (int ch = 0; ch < CHANNELS; ch++) begin
          one[ch] = row.data[(rows_taken+i)%BLOCK_ROWS][ch];
        end
        stored_rows[rows_taken+i] = one;
      end
      rows_taken += int'(row.count);

      // the older slots still hold the rows that complete the batch's words
      for (int r = rows_taken - BLOCK_ROWS; r < rows_taken; r++) begin
        if (r >= 0 && row.data[r%BLOCK_ROWS] != stored_rows[r]) begin
          $fatal(1, "block buffer slot %0d does not hold row %0d at a take", r % BLOCK_ROWS, r);
        end
      end
    end
    if (rst_n) begin
      if (evt.start) begin
        starts.push_back('{base: int'(evt.start_row), missing: evt.start_missing,
                         realigned: evt.start_realigned});
      end
      if (evt.data_end) begin
        data_ends.push_back(int'(evt.data_end_row));
      end
      if (evt.start) start_cycle = core_cycle;
      for (int p = 0; p < PORTS; p++) begin
        if (evt.port_lost[p]) begin
          lost_count[p]++;
          lost_cycle[p] = core_cycle;
        end

        // the sequencer charges this loss to the event before the start
        if (evt.start && evt.port_lost[p] && evt.admitted[p]) begin
          $fatal(1, "port %0d of the marked row lost in the evt.start cycle", p);
        end
      end
      for (int ch = 0; ch < CHANNELS; ch++) begin
        if (ctl.pattern_error[ch]) pattern_errors[ch]++;
      end
    end
  end

  // The sequencer's figures: each event start binds the next entry of the
  // plan, whose loss_cycles and reach become the newest. rejoin_cycles is the
  // longer loss_cycles of that entry and the one after it (zero counting as
  // the longest), cut to half the shorter change time, at most 255.
  function automatic int unsigned change_of(input entry_t entry);
    return (16 * CORE_KHZ + entry.rate_khz - 1) / entry.rate_khz;
  endfunction

  function automatic logic [7:0] rejoin_of(input entry_t newest, input entry_t next);
    int unsigned longer;
    int unsigned half;
    longer = (newest.loss > next.loss) ? newest.loss : next.loss;
    if (newest.loss == 0 || next.loss == 0 || longer > 255) longer = 255;
    half = change_of(newest);
    if (change_of(next) < half) half = change_of(next);
    half = (half - 1) / 2;
    return 8'((longer < half) ? longer : half);
  endfunction

  always @(posedge clk) begin
    if (rst_n && evt.start && plan.size() > 0) begin
      entry_t bound;
      bound = plan.pop_front();
      ctl.loss_cycles <= 8'(bound.loss);
      evt.rejoin_cycles <= rejoin_of(bound, (plan.size() > 0) ? plan[0] : bound);
      evt.reach_rows <= reach_t'(bound.reach);
    end
  end

  // figures set outside the plan take the longer loss_cycles alone
  task automatic set_loss(input int unsigned cycles);
    int unsigned next;
    next = (plan.size() > 0) ? plan[0].loss : cycles;
    ctl.loss_cycles = 8'(cycles);
    evt.rejoin_cycles = 8'((next > cycles) ? next : cycles);
  endtask

  task automatic frames(input int unsigned count);
    repeat (count) @(adc_rise);
  endtask

  task automatic core_reset();
    @(negedge clk);
    rst_n = 1'b0;
    evt.reach_rows = REACH_NONE;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    starts.delete();
    triggers.delete();
    data_ends.delete();
    stored_rows.delete();
    rows_taken = 0;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      offset[ch] = '0;
    end
    @(negedge clk);
    write_offsets();
  endtask

  // offsets, some large enough to saturate
  task automatic write_offsets();
    for (int ch = 0; ch < CHANNELS; ch++) begin
      sample_t value;
      value = ($urandom % 8 == 0) ? sample_t'(-8192 + int'($urandom % 1000)) : sample_t'(int'($urandom % 1000) - 500);
      @(negedge clk);
      ctl.tbl_valid = 1'b1;
      ctl.tbl_id = TBL_OFFSET;
      ctl.tbl_index = TBL_INDEX_W'(ch);
      ctl.tbl_data = 32'(value);
      offset[ch] = value;
    end
    @(negedge clk);
    ctl.tbl_valid = 1'b0;
  endtask

  task automatic set_rate(input int unsigned new_period);
    adc_running = 1'b0;
    #(200000);
    period = new_period;
    for (int p = 0; p < PORTS; p++) begin
      skew[p] = $urandom % (period / 4 - 1000);
    end
    set_loss((period * 5) / (2 * 2 * CORE_HALF));
    #($urandom % 3000);
    adc_running = 1'b1;
  endtask

  // the trigger rises on a falling adc edge and stays high for two periods
  task automatic trigger(input logic [PORTS-1:0] missing, input logic [PORTS-1:0] realigned);
    trigger_t item;
    @(adc_fall);
    tx_trigger = 1'b1;
    item.mark = adc_index + 1;
    item.missing = missing;
    item.realigned = realigned;
    foreach (item.disturbed[p]) item.disturbed[p] = QUIET;
    triggers.push_back(item);
    repeat (2) @(adc_fall);
    tx_trigger = 1'b0;
  endtask

  function automatic void disturb(input int unsigned port, input int unsigned kind);
    triggers[triggers.size()-1].disturbed[port] = kind;
  endfunction

  // release the afe resets of the running ports a few frames after their
  // clocks start, away from every rising frame edge
  task automatic afe_power_up();
    frames(POWER_UP_FRAMES);
    @(adc_fall);
    for (int p = 0; p < PORTS; p++) begin
      if (!port_stopped[p]) afe_rst_n[p] = 1'b1;
    end
  endtask

  task automatic afe_reset(input int unsigned port, input int unsigned cycles);
    @(negedge afe_clk[port]);
    afe_rst_n[port] = 1'b0;
    repeat (cycles) @(negedge afe_clk[port]);
    afe_rst_n[port] = 1'b1;
  endtask

  // rows of every event against the adc model
  task automatic check_events();
    checked_events += starts.size();
    if (starts.size() != triggers.size()) begin
      $fatal(1, "%0d event starts for %0d triggers", starts.size(), triggers.size());
    end
    foreach (starts[i]) begin
      int signed last;
      last = rows_taken;
      if (i + 1 < starts.size()) last = starts[i+1].base;
      foreach (data_ends[j]) begin
        if (data_ends[j] >= starts[i].base && data_ends[j] < last) last = data_ends[j];
      end
      if (starts[i].missing != triggers[i].missing) begin
        $fatal(1, "event %0d: missing %b, expected %b", i, starts[i].missing, triggers[i].missing);
      end
      if (starts[i].realigned != triggers[i].realigned) begin
        $fatal(1, "event %0d: realigned %b, expected %b", i, starts[i].realigned,
               triggers[i].realigned);
      end
      for (int p = 0; p < PORTS; p++) begin
        bit zeroed;
        zeroed = 1'b0;
        if (triggers[i].disturbed[p] == SKIP) continue;
        for (int r = starts[i].base; r < last; r++) begin
          bit all_zero;
          bit any_expected;
          all_zero = 1'b1;
          any_expected = 1'b0;
          for (int l = 0; l < LANES; l++) begin
            if (stored_rows[r][p*LANES+l] != '0) all_zero = 1'b0;
            if (processed(p, l, triggers[i].mark + r - starts[i].base) != '0) any_expected = 1'b1;
          end
          if (triggers[i].missing[p]) begin
            if (!all_zero) $fatal(1, "event %0d row %0d: missing port %0d not zero", i, r, p);
            continue;
          end
          if (all_zero && any_expected && triggers[i].disturbed[p] == LOSSY) zeroed = 1'b1;
          for (int l = 0; l < LANES; l++) begin
            sample_t want;
            want = zeroed ? '0 : processed(p, l, triggers[i].mark + r - starts[i].base);
            if (stored_rows[r][p*LANES+l] != want) begin
              $fatal(1, "event %0d row %0d (k %0d) port %0d lane %0d: %0d, expected %0d", i, r,
                     r - starts[i].base, p, l, stored_rows[r][p*LANES+l], want);
            end
            checked_samples++;
          end
        end
      end
    end
  endtask

  // the frame clocks change rate at the next edge without stopping
  task automatic change_rate(input int unsigned new_period);
    @(adc_rise);
    period = new_period;
  endtask

  // a port misses edges within the newest event
  task automatic drop_edges(input int unsigned port, input int unsigned count);
    miss_edges(port, count, 1'b1);
  endtask

  // A port lost from its first missing sample holds its samples up to that
  // one and zero from there to the end of the event.
  task automatic check_dropouts();
    foreach (dropouts[i]) begin
      int unsigned e;
      int unsigned p;
      int signed first_zero;
      int signed last;
      e = dropouts[i].event_index;
      p = dropouts[i].port;
      first_zero = starts[e].base + dropouts[i].first_missing - triggers[e].mark;
      last = starts[e+1].base;
      for (int r = starts[e].base; r < last; r++) begin
        for (int l = 0; l < LANES; l++) begin
          sample_t want;
          want = (r < first_zero) ? processed(p, l, triggers[e].mark + r - starts[e].base) : '0;
          if (stored_rows[r][p*LANES+l] != want) begin
            $fatal(1, "dropout event %0d row %0d (first missing %0d) port %0d lane %0d: %0d, expected %0d",
                   e, r, first_zero, p, l, stored_rows[r][p*LANES+l], want);
          end
          checked_samples++;
        end
      end
    end
  endtask

  task automatic frames_to(input int signed index);
    while (adc_index < index) @(adc_rise);
  endtask

  // A port whose last entry before a gap is row k of the event is timed
  // against rejoin_cycles once its entry of row reach - 1 is in, and against
  // loss_cycles before that or without a reach.
  function automatic bit rule_lost(input int signed last_k, input int unsigned gap_ps,
                                   input entry_t entry, input entry_t next);
    bit rows_in;
    int unsigned limit;
    rows_in = (entry.reach != REACH_NONE) && (last_k + 1 >= int'(entry.reach));
    limit = rows_in ? int'(rejoin_of(entry, next)) : entry.loss;
    return (limit != 0) && (gap_ps > limit * 2 * CORE_HALF);
  endfunction

  // a port misses edges and is either lost or stays admitted with its later
  // samples early
  task automatic miss_edges(input int unsigned port, input int unsigned count, input bit lost);
    @(adc_fall);
    port_stopped[port] = 1'b1;
    disturb(port, SKIP);
    if (lost) begin
      dropouts.push_back('{event_index: triggers.size() - 1, port: port,
                          first_missing: adc_index + 1});
    end else begin
      slips.push_back('{event_index: triggers.size() - 1, port: port,
                       first_missing: adc_index + 1, count: count});
    end
    repeat (count) @(adc_fall);
    port_stopped[port] = 1'b0;
  endtask

  // A port that stays admitted through missed edges holds each later sample
  // of the event as many rows early as it missed edges.
  task automatic check_slips();
    foreach (slips[i]) begin
      int unsigned e;
      int unsigned p;
      int signed first_k;
      e = slips[i].event_index;
      p = slips[i].port;
      first_k = slips[i].first_missing - triggers[e].mark;
      for (int r = starts[e].base; r < starts[e+1].base; r++) begin
        int signed index;
        index = triggers[e].mark + r - starts[e].base;
        if (r - starts[e].base >= first_k) index += int'(slips[i].count);
        for (int l = 0; l < LANES; l++) begin
          if (stored_rows[r][p*LANES+l] != processed(p, l, index)) begin
            $fatal(1, "slip event %0d row %0d (first missing k %0d) port %0d lane %0d: %0d, expected %0d",
                   e, r, first_k, p, l, stored_rows[r][p*LANES+l], processed(p, l, index));
          end
          checked_samples++;
        end
      end
    end
  endtask

  function automatic void expect_losses(input string where, input int unsigned counted[PORTS],
                                        input logic [PORTS-1:0] lost);
    for (int p = 0; p < PORTS; p++) begin
      if (lost_count[p] - counted[p] != (lost[p] ? 1 : 0)) begin
        $fatal(1, "%s: port %0d lost %0d times, expected %0d", where, p, lost_count[p] - counted[p],
               lost[p] ? 1 : 0);
      end
    end
  endfunction

  task automatic run_event(input int unsigned samples);
    frames(samples);
  endtask

  // a 40 MS/s event with loss_cycles 20 and no reach, then a drop to 10 MS/s
  // six periods before the next trigger, which must lose every port once with
  // a data end
  task automatic drop_rate(input string where, output int unsigned ends);
    int unsigned counted[PORTS];
    plan = '{'{20, REACH_NONE, 40000}, '{200, REACH_NONE, 10000}, '{20, REACH_NONE, 40000}};
    set_loss(ctl.loss_cycles);
    trigger('0, '0);
    run_event(126);
    ends = data_ends.size();
    counted = lost_count;
    for (int p = 0; p < PORTS; p++) begin
      disturb(p, LOSSY);
    end
    change_rate(100000);
    frames(6);
    expect_losses(where, counted, '1);
    if (data_ends.size() != ends + 1) $fatal(1, "no data end at the %s", where);
  endtask

  // A 40 MS/s event whose clocks slow to 10 MHz from the edge after row k,
  // the next mark six periods later, a 10 MS/s event, and the rise back. With
  // hold the store takes no batch from about 18 rows before the drop to past
  // the first slow edge, so the rows up to k wait in the FIFOs.
  task automatic rate_drop(input string where, input entry_t entry, input entry_t slow_entry,
                           input int unsigned last_fast_k, input bit hold);
    int unsigned counted[PORTS];
    int unsigned ends;
    int signed mark;
    bit lost;
    plan = '{entry, slow_entry, '{20, 125, 40000}};
    lost = rule_lost(int'(last_fast_k), SLOW, entry, slow_entry);
    trigger('0, '0);
    mark = triggers[triggers.size()-1].mark;
    slow_period = SLOW;
    slow_index = mark + int'(last_fast_k);
    counted = lost_count;
    ends = data_ends.size();
    if (hold) begin
      frames_to(slow_index - 18);
      @(posedge clk iff row.take);
      hold_takes = 1'b1;
    end
    frames_to(slow_index);
    if (hold && (int'(row.count) != BATCH_ROWS
        || int'(row.first_row) + BATCH_ROWS > starts[starts.size()-1].base + int'(last_fast_k))) begin
      $fatal(1, "%s: row k %0d is not held back at the drop", where, last_fast_k);
    end
    frames_to(slow_index + 1);
    if (hold) begin
      repeat (30) @(posedge clk);
      hold_takes = 1'b0;
    end
    if (lost) begin
      for (int p = 0; p < PORTS; p++) disturb(p, LOSSY);
    end
    frames_to(slow_index + 5);
    trigger('0, '0);
    expect_losses(where, counted, lost ? '1 : '0);
    if (data_ends.size() != ends + (lost ? 1 : 0)) $fatal(1, "%s: %0d data ends", where,
                                                         data_ends.size() - ends);
    counted = lost_count;
    ends = data_ends.size();
    run_event(135);
    change_rate(FAST);
    slow_index = -1;
    frames(6);
    expect_losses({where, ", 10 MS/s event"}, counted, '0);
    if (data_ends.size() != ends) $fatal(1, "%s: data end in the 10 MS/s event", where);
  endtask

  // One port misses edges from sample first_k of an event. It is lost from
  // its first missing sample or slips, as the rule says, and the next event
  // starts with every port, the others realigned after a slip.
  task automatic stop_port(input string where, input int unsigned port, input entry_t entry,
                           input entry_t next, input int unsigned first_k,
                           input int unsigned edges);
    int unsigned counted[PORTS];
    int unsigned ends;
    int signed mark;
    int unsigned end_k;
    bit lost;
    plan = '{entry, next};
    lost = rule_lost(int'(first_k) - 1, (edges + 1) * FAST, entry, next);
    trigger('0, '0);
    mark = triggers[triggers.size()-1].mark;
    counted = lost_count;
    ends = data_ends.size();
    frames_to(mark + int'(first_k) - 1);
    miss_edges(port, edges, lost);
    end_k = first_k + 40;
    if (entry.reach != REACH_NONE && entry.reach + 10 > end_k) end_k = entry.reach + 10;
    frames_to(mark + int'(end_k));
    expect_losses(where, counted, lost ? PORTS'(1) << port : '0);
    if (data_ends.size() != ends) $fatal(1, "%s: data end at the stop of one port", where);
    trigger('0, lost ? '0 : ~(PORTS'(1) << port));
    run_event(40);
  endtask

  // A port's core FIFO half is reset while rows are held back, so that its
  // FIFO had entries. It rejoins at the next marked row and stops before its
  // rows are in, which is a loss only if its fill restarted from zero.
  task automatic reset_with_backlog(input int unsigned port);
    int unsigned counted[PORTS];
    int signed mark;
    plan = '{'{20, 125, 40000}, '{66, 125, 40000}};
    trigger('0, '0);
    mark = triggers[triggers.size()-1].mark;
    frames_to(mark + 20);
    @(posedge clk iff row.take);
    hold_takes = 1'b1;
    frames(10);
    if (int'(row.count) != BATCH_ROWS) $fatal(1, "core FIFO reset: no rows held back");
    counted = lost_count;
    disturb(port, LOSSY);
    afe_reset(port, 1);
    hold_takes = 1'b0;
    frames_to(mark + 100);
    expect_losses("core FIFO reset with rows held back", counted, PORTS'(1) << port);
    stop_port("stop after a core FIFO reset", port, '{20, 125, 40000}, '{66, 125, 40000}, 123, 2);
  endtask

  initial begin
    logic [PORTS-1:0] none;
    none = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    core_cycle = 0;
    adc_running = 1'b0;
    pattern_source = 0;
    glitch_port = -1;
    glitch_index = -1;
    slow_index = -1;
    slow_period = SLOW;
    hold_takes = 1'b0;
    evt.reach_rows = REACH_NONE;
    checked_samples = 0;
    checked_events = 0;
    tx_trigger = 1'b0;
    afe_data = '0;
    foreach (port_stopped[p]) port_stopped[p] = 1'b0;
    foreach (lost_count[p]) lost_count[p] = 0;
    foreach (pattern_errors[ch]) pattern_errors[ch] = 0;
    ctl.glb = '0;
    ctl.glb.gather_cycles = 8'(GATHER);
    ctl.tbl_valid = 1'b0;
    ctl.tbl_id = TBL_OFFSET;
    ctl.tbl_index = '0;
    ctl.tbl_data = '0;
    for (int ch = 0; ch < CHANNELS; ch++) ctl.chan_mask[ch] = ($urandom % 16 == 0);
    rst_n = 1'b0;
    afe_rst_n = '0;
    row.take = 1'b0;

    // power-up at 40 MS/s with port 3 dead, which stays in reset until its
    // clock runs, then the first trigger after core reset
    port_stopped[3] = 1'b1;
    set_rate(25000);
    afe_power_up();
    frames(40);
    core_reset();
    frames(40);
    trigger(8'b0000_1000, none);
    run_event(200);
    port_stopped[3] = 1'b0;
    afe_power_up();
    frames(40);

    // port 3 joins, then clean events with the trigger at any phase
    for (int i = 0; i < 12; i++) begin
      trigger(none, none);
      run_event(60 + $urandom % 40);
      #($urandom % 7000);
    end

    // lost frame clock and rejoin at 40 MS/s
    trigger(none, none);
    run_event(50);
    port_stopped[5] = 1'b1;
    disturb(5, LOSSY);
    run_event(60);
    port_stopped[5] = 1'b0;
    run_event(60);
    trigger(none, none);
    run_event(100);

    // each afe domain reset alone, short and long
    afe_reset(1, 2);
    disturb(1, LOSSY);
    run_event(60);
    trigger(none, none);
    run_event(30);
    afe_reset(6, 30);
    disturb(6, LOSSY);
    run_event(80);
    trigger(none, none);
    run_event(100);

    // a stopped clock restarts one edge after the marked edge, with the
    // trigger still high, and must not take that edge as its mark
    port_stopped[6] = 1'b1;
    disturb(6, LOSSY);
    run_event(60);
    fork
      trigger(8'b0100_0000, none);
      begin
        @(adc_fall);
        @(adc_rise);
        #(period / 2);
        port_stopped[6] = 1'b0;
      end
    join
    run_event(60);
    trigger(none, none);
    run_event(60);

    // every frame clock stops, then the next event runs
    for (int p = 0; p < PORTS; p++) begin
      disturb(p, LOSSY);
    end
    adc_running = 1'b0;
    #(3000000);
    adc_running = 1'b1;
    frames(40);
    trigger(none, none);
    run_event(100);
    if (data_ends.size() != 1)
      $fatal(1, "%0d data ends after every clock stopped, expected 1", data_ends.size());

    // no port delivers a mark, so the fallback starts an empty event
    for (int p = 0; p < PORTS; p++) begin
      disturb(p, LOSSY);
      port_stopped[p] = 1'b1;
    end
    frames(20);
    trigger('1, none);
    frames(160);
    if (data_ends.size() != 3)
      $fatal(1, "%0d data ends after the fallback start, expected 3", data_ends.size());
    if (data_ends[2] != starts[starts.size()-1].base) $fatal(1, "fallback event is not empty");
    for (int p = 0; p < PORTS; p++) begin
      port_stopped[p] = 1'b0;
    end
    frames(20);

    // a loss timeout longer than the fifo: the other ports overflow and
    // leave through the gap flag instead of slipping a sample
    trigger(none, none);
    run_event(60);
    set_loss(255);
    for (int p = 0; p < PORTS; p++) begin
      disturb(p, LOSSY);
    end
    port_stopped[0] = 1'b1;
    run_event(80);
    if (data_ends.size() != 4) begin
      $fatal(1, "%0d data ends after the overflow, expected 4", data_ends.size());
    end
    port_stopped[0] = 1'b0;
    set_loss((period * 5) / (2 * 2 * CORE_HALF));
    frames(20);

    // 10 MS/s: rejoin, then a port that gains a sample
    for (int p = 0; p < PORTS; p++) begin
      disturb(p, LOSSY);
    end
    set_rate(100000);
    frames(20);
    trigger(none, none);
    run_event(60);
    port_stopped[2] = 1'b1;
    disturb(2, LOSSY);
    run_event(30);
    port_stopped[2] = 1'b0;
    run_event(30);
    trigger(none, none);
    run_event(60);
    for (int i = 0; i < 4; i++) begin
      trigger(none, none);
      run_event(40 + $urandom % 20);
      #($urandom % 7000);
    end
    // with a short gather window the late mark of a joining port misses its
    // marked row, goes stale and must not start the next event early
    for (int p = 0; p < PORTS; p++) begin
      skew[p] = 0;
    end
    skew[7] = period / 4 - 1000;
    trigger(none, none);
    run_event(20);
    port_stopped[7] = 1'b1;
    disturb(7, LOSSY);
    run_event(30);
    port_stopped[7] = 1'b0;
    run_event(20);
    ctl.glb.gather_cycles = 8'd1;
    trigger(8'b1000_0000, none);
    run_event(40);
    ctl.glb.gather_cycles = 8'(GATHER);
    trigger(none, none);
    run_event(40);

    // an extra edge in the low phase gives port 4 a duplicate sample
    @(adc_fall);
    #(period * 3 / 10);
    afe_clk[4] = 1'b1;
    #(period / 20);
    afe_clk[4] = 1'b0;
    disturb(4, SKIP);
    run_event(40);
    trigger(none, 8'b0001_0000);
    run_event(60);
    check_events();

    // each test pattern with one bad sample
    set_rate(25000);
    frames(20);
    trigger(none, none);
    run_event(40);
    ctl.glb.pattern_word = PATTERN_WORD;
    for (int mode = 1; mode <= 3; mode++) begin
      pattern_source = mode;
      frames(10);
      foreach (pattern_errors[ch]) pattern_errors[ch] = 0;
      ctl.glb.pattern_mode = 2'(mode);
      run_event(100);
      glitch_port  = 2;
      glitch_index = adc_index + 5;
      run_event(100);
      ctl.glb.pattern_mode = 2'd0;
      frames(10);
      for (int ch = 0; ch < CHANNELS; ch++) begin
        if (pattern_errors[ch] != ((ch == 2 * LANES) ? 1 : 0)) begin
          $fatal(1, "pattern mode %0d channel %0d: %0d pattern errors", mode, ch,
                 pattern_errors[ch]);
        end
      end
    end

    // a core reset alone in mid-traffic
    pattern_source = 0;
    core_reset();
    frames(30);
    trigger(none, none);
    run_event(100);
    check_events();

    // The rate drops from 40 to 10 MS/s six periods before a trigger while
    // the newest event, without a reach, has a loss_cycles of 20 below the
    // new period, and rises again before the next. Every port is lost once
    // at the drop, the data end follows, and both later events have every
    // port in full.
    begin
      int unsigned counted[PORTS];
      int unsigned ends;
      drop_rate("rate drop", ends);
      trigger(none, none);
      run_event(126);
      counted = lost_count;
      change_rate(25000);
      frames(6);
      trigger(none, none);
      run_event(126);
      expect_losses("10 MS/s event and the rate rise", counted, '0);
      if (data_ends.size() != ends + 1) $fatal(1, "data end after the rate drop");
    end

    // The same drop with a gather window of 24, longer than the old
    // loss_cycles. The ports that join the 10 MS/s marked row must not be
    // lost against the old timeout before the new one arrives.
    begin
      int unsigned counted[PORTS];
      int unsigned ends;
      drop_rate("rate drop, gather 24", ends);
      ctl.glb.gather_cycles = 8'd24;
      counted = lost_count;
      trigger(none, none);
      run_event(126);
      ctl.glb.gather_cycles = 8'(GATHER);
      expect_losses("10 MS/s event, gather 24", counted, '0);
      if (data_ends.size() != ends + 1) $fatal(1, "data end in the 10 MS/s event, gather 24");
      change_rate(25000);
      frames(6);
      trigger(none, none);
      run_event(60);
    end

    // At 40 MS/s a port rejoins at a marked row and stops right after its
    // marked entry, with loss_cycles 14 and rejoin_cycles 66 in the window.
    // It must be in the marked row, be lost once after evt.start, so that
    // the new event is flagged, and then rejoin the event after.
    begin
      int unsigned counted[PORTS];
      int unsigned ends;
      int unsigned rejoining;
      rejoining = $urandom % PORTS;
      plan = '{'{14, REACH_NONE, 40000}, '{66, REACH_NONE, 40000}, '{14, REACH_NONE, 40000}};
      set_loss(ctl.loss_cycles);
      trigger(none, none);
      run_event(40);
      drop_edges(rejoining, 4);
      dropouts.pop_back();
      disturb(rejoining, LOSSY);
      run_event(20);
      counted = lost_count;
      ends = data_ends.size();
      fork
        trigger(none, none);
        begin
          @(adc_fall);
          @(adc_fall);
          port_stopped[rejoining] = 1'b1;
        end
      join
      disturb(rejoining, LOSSY);
      run_event(30);
      expect_losses("rejoining port stopped after its mark", counted, PORTS'(1) << rejoining);
      if (lost_cycle[rejoining] <= start_cycle) begin
        $fatal(1, "rejoining port %0d lost in cycle %0d, not after the start in cycle %0d",
               rejoining, lost_cycle[rejoining], start_cycle);
      end
      if (data_ends.size() != ends) $fatal(1, "data end at the loss of the rejoining port");
      port_stopped[rejoining] = 1'b0;
      run_event(20);
      trigger(none, none);
      run_event(40);
    end

    // A port misses one, two and three edges within events whose
    // loss_cycles of 13 is below the gap, while rejoin_cycles is the 66 of
    // the clean event after each. The port is lost alone from its first
    // missing sample, and the next event runs with it.
    for (int edges = 1; edges <= 3; edges++) begin
      int unsigned counted[PORTS];
      int unsigned ends;
      int unsigned dropped;
      dropped = $urandom % PORTS;
      plan = '{'{13, REACH_NONE, 40000}, '{66, REACH_NONE, 40000}};
      set_loss(ctl.loss_cycles);
      trigger(none, none);
      run_event(40);
      ends = data_ends.size();
      counted = lost_count;
      drop_edges(dropped, edges);
      run_event(40);
      expect_losses("dropout", counted, PORTS'(1) << dropped);
      if (data_ends.size() != ends) $fatal(1, "data end at a dropout of one port");
      trigger(none, none);
      run_event(60);
    end
    trigger(none, none);
    run_event(40);
    check_events();
    check_dropouts();

    // loss timeout across the rows of an event
    rate_drop("customer's rate drop", '{20, 125, 40000}, '{200, 130, 10000}, 124, 1'b0);
    rate_drop("rate drop with rows held back", '{20, 125, 40000}, '{200, 130, 10000}, 124, 1'b1);
    rate_drop("rate drop without a reach", '{20, REACH_NONE, 40000}, '{200, 130, 10000}, 124,
              1'b0);
    rate_drop("rate drop in a consumed event", '{20, 0, 40000}, '{200, 130, 10000}, 10, 1'b0);
    stop_port("two edges mid-event", $urandom % PORTS, '{20, 125, 40000}, '{66, 125, 40000}, 42, 2);
    stop_port("three edges mid-event", $urandom % PORTS, '{20, 125, 40000}, '{66, 125, 40000}, 42,
              3);
    stop_port("one edge mid-event", $urandom % PORTS, '{14, 125, 40000}, '{66, 125, 40000}, 42, 1);
    stop_port("first missing row B+Z-1", $urandom % PORTS, '{20, 125, 40000}, '{66, 125, 40000},
              124, 2);
    stop_port("first missing row B+Z", $urandom % PORTS, '{20, 125, 40000}, '{66, 125, 40000}, 125,
              2);
    stop_port("slip in a consumed event", $urandom % PORTS, '{20, 0, 40000}, '{66, 125, 40000}, 42,
              2);

    // every port stops, the trigger starts an empty event by the fallback,
    // then a marked row and a drop after its rows
    begin
      int unsigned ends;
      ends = data_ends.size();
      for (int p = 0; p < PORTS; p++) begin
        disturb(p, LOSSY);
        port_stopped[p] = 1'b1;
      end
      frames(20);
      plan = '{'{20, 125, 40000}};
      trigger('1, none);
      frames(160);
      if (data_ends.size() != ends + 2) $fatal(1, "%0d data ends at the fallback start, expected 2",
                                               data_ends.size() - ends);
      for (int p = 0; p < PORTS; p++) begin
        port_stopped[p] = 1'b0;
      end
      frames(20);
      rate_drop("rate drop after a fallback start", '{20, 125, 40000}, '{200, 130, 10000}, 124,
                1'b0);
    end

    reset_with_backlog($urandom % PORTS);
    trigger(none, none);
    run_event(40);
    check_events();
    check_dropouts();
    check_slips();

    if (checked_samples < 100000) $fatal(1, "only %0d samples checked", checked_samples);
    $display("checked %0d samples in %0d events, port losses %p", checked_samples, checked_events,
             lost_count);
    $display("TEST PASSED");
    $finish;
  end

  // watchdog
  initial begin
    #(400000000);
    $fatal(1, "watchdog: ingress test did not finish");
  end

endmodule
