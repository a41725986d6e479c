// sequencer reference
event_cfg_t ref_active[64];
event_cfg_t ref_new[64];
event_cfg_t bank_cfg[2][64];
words_t bank_words[2][64];
bit bank_known[2][64];
int unsigned tb_shadow;
int unsigned ref_len;
int unsigned ref_new_len;
bit ref_valid;
bit ref_pending;
int unsigned ref_ptr;
int unsigned ref_next_ctx;
bit ref_alloc[CONTEXTS];
bit ref_trig[CONTEXTS];
bit ref_end[CONTEXTS];
row_t ref_end_row[CONTEXTS];
bit ref_flip_of[CONTEXTS];
int unsigned ref_entry_of[CONTEXTS];
event_cfg_t ref_cfg_of[CONTEXTS];
bit ref_waiting;
bit alloc_bind_expected;
int unsigned ref_waiting_ctx;
bit ref_newest_live;
int unsigned ref_newest;
bit ref_started;
int unsigned ref_triggers;
int unsigned swap_write_cycle;
int unsigned span_checks;
int unsigned ref_skips;
int unsigned ref_swaps_done;
logic [31:0] ref_swap_trigger;
logic [7:0] ref_loss;
bit ref_loss_set;
logic [15:0] ref_loss_fs;
bit ref_loss_unknown;
int unsigned prep_expect[$];
bit auto_prep;
int unsigned prep_wait;
bit prep_running;
int unsigned prep_done_wait;
int unsigned prep_done_max = 8;
int unsigned prep_started_ctx;
bit ref_prep_busy[CONTEXTS];
logic [CONTEXTS-1:0] alloc_prev;
int unsigned allocations;

// trigger hold-off: figures per copy and context, and the state of the
// register manual in cycles of the testbench
localparam longint HOLD_GAP_MAX = (longint'(1) << 26) - 1;
localparam longint HOLD_SKIP_MAX = longint'(1) << 25;
localparam longint HOLD_ALLOC = 18;
localparam longint HOLD_SKIP_PREP = 35;
localparam longint HOLD_SKIP_FOUND = 31;
figures_t bank_fig[64];
figures_t ref_fig_active[64];
figures_t ref_fig_new[64];
figures_t ref_fig_of[CONTEXTS];
bit hold_bound;
longint hold_last;
longint hold_delay;
longint hold_free_last;
longint hold_free_before;
longint hold_prep_done;
longint hold_latest_start;
longint pulse_cycle;
bit pulse_ready;
longint last_start_cycle;
int unsigned ref_hold_skips;

function automatic void hold_reset();
  hold_bound = 0;
  hold_last = 0;
  hold_delay = 0;
  hold_free_last = 0;
  hold_free_before = 0;
  hold_prep_done = 0;
  hold_latest_start = 0;
  pulse_ready = 0;
endfunction

function automatic longint hold_max(input longint a, input longint b);
  return (a > b) ? a : b;
endfunction

function automatic longint hold_min(input longint a, input longint b);
  return (a < b) ? a : b;
endfunction

// Reach and rejoin timeout of the ingress. A staging copy ends within
// STAGE_SETTLE cycles of its start, and the rejoin timeout follows the state
// of two cycles earlier, so the monitor compares it only once neither can
// be in flight. Mismatches are collected and fail the run at its end.
localparam int unsigned STAGE_SETTLE = 24;
localparam int unsigned CORE_KHZ = 333333;

reach_t ref_reach;
bit reach_busy;
bit reach_watch;
bit swap_checking;
longint event_cycle;
longint stage_cycle;
int unsigned reach_checks;
int unsigned rejoin_checks;
int unsigned reach_miss_count[string];
string reach_miss_first[string];

task automatic expect_reach(input string what, input logic [63:0] got, input logic [63:0] want);
  checks++;
  if (got !== want) begin
    if (!reach_miss_count.exists(what)) begin
      reach_miss_count[what] = 0;
      reach_miss_first[what] = $sformatf("%s: got %0d, expected %0d (cycle %0d)", what, got, want,
                                         cycle);
      $display("  MISMATCH %s", reach_miss_first[what]);
    end
    reach_miss_count[what]++;
  end
endtask

function automatic void note_event();
  event_cycle = longint'(cycle);
endfunction

function automatic void note_restage();
  event_cycle = longint'(cycle);
  stage_cycle = longint'(cycle);
endfunction

function automatic bit stage_settled();
  return !swap_checking && longint'(cycle) >= stage_cycle + STAGE_SETTLE;
endfunction

// change time W of a sample rate, ceil(16 * CORE_KHZ / fs_khz)
function automatic int unsigned change_of(input logic [15:0] fs_khz);
  return (16 * CORE_KHZ + int'(fs_khz) - 1) / int'(fs_khz);
endfunction

// the entry that the staging copy holds once it is complete
function automatic bit ref_peek_next(output event_cfg_t cfg);
  cfg = '0;
  if (ref_pending && (!ref_valid || ref_active[ref_ptr].frame_first)) begin
    cfg = ref_new[0];
    return 1;
  end
  if (ref_valid) begin
    cfg = ref_active[ref_ptr];
    return 1;
  end
  return 0;
endfunction

// rejoin_cycles once the newest entry is known, from its loss and rate and
// those of the next entry
function automatic int unsigned rejoin_pair(input int unsigned own, input logic [15:0] own_fs,
                                            input event_cfg_t next_cfg);
  int unsigned next;
  int unsigned term;
  int unsigned change;
  next = next_cfg.loss_cycles;
  term = (own == 0 || next == 0) ? 255 : ((own > next) ? own : next);
  change = change_of(own_fs);
  if (change_of(next_cfg.fs_khz) < change) change = change_of(next_cfg.fs_khz);
  change = (change - 1) / 2;
  return (change < term) ? change : term;
endfunction

// rejoin_cycles from the newest and the next entry; known is clear while the
// value depends on a staging copy or a consume that the testbench does not time
function automatic int unsigned rejoin_ref(output bit known);
  event_cfg_t next_cfg;
  bit has_next;
  int unsigned own;
  int unsigned next;
  int unsigned larger;
  known = 0;
  if (ref_loss_unknown || swap_checking) return 0;
  if (ref_waiting) begin
    next_cfg = ref_cfg_of[ref_waiting_ctx];
    has_next = 1;
  end else begin
    has_next = ref_peek_next(next_cfg);
    if (has_next && !stage_settled()) return 0;
  end
  own = ref_loss_set ? int'(ref_loss) : int'(mirror[TIMING][15:8]);
  next = has_next ? int'(next_cfg.loss_cycles) : 0;
  larger = (own > next) ? own : next;
  known = 1;
  if (!ref_loss_set) return larger;
  if (!has_next) begin
    known = 0;
    return 0;
  end
  return rejoin_pair(own, ref_loss_fs, next_cfg);
endfunction

always @(negedge clk) begin
  if (!rst_n) begin
    note_restage();
  end else if (reach_watch && !reach_busy) begin
    expect_reach("reach_rows held between triggers", 64'(evt.reach_rows), 64'(ref_reach));
    if (longint'(cycle) >= event_cycle + 3) begin
      bit known;
      int unsigned want;
      want = rejoin_ref(known);
      if (known) begin
        expect_reach("rejoin_cycles", 64'(evt.rejoin_cycles), 64'(want));
        rejoin_checks++;
      end
    end
  end
end

function automatic void ref_reset();
  ref_reach = REACH_NONE;
  reach_busy = 0;
  swap_checking = 0;
  ref_loss_fs = 0;
  ref_loss_unknown = 0;
  ref_len = 0;
  ref_new_len = 0;
  ref_valid = 0;
  ref_pending = 0;
  ref_ptr = 0;
  ref_next_ctx = 0;
  for (int c = 0; c < CONTEXTS; c++) begin
    ref_alloc[c] = 0;
    ref_trig[c] = 0;
    ref_end[c] = 0;
    ref_flip_of[c] = 0;
    ref_entry_of[c] = 0;
  end
  ref_waiting = 0;
  alloc_bind_expected = 0;
  ref_waiting_ctx = 0;
  ref_newest_live = 0;
  ref_newest = 0;
  ref_started = 0;
  ref_triggers = 0;
  ref_skips = 0;
  ref_swaps_done = 0;
  ref_swap_trigger = 0;
  ref_loss_set = 0;
  ref_loss = 0;
  prep_expect = {};
  prep_running = 0;
  for (int c = 0; c < CONTEXTS; c++) ref_prep_busy[c] = 0;
  alloc_prev = '0;
  hold_reset();
  tb_shadow = 1;
  for (int i = 0; i < 64; i++) begin
    bank_known[0][i] = 0;
    bank_known[1][i] = 0;
  end
endfunction

// next entry of the sequence, with the swap taking effect at a frame start
function automatic bit ref_take_next(output int unsigned entry, output bit flipped,
                                     output event_cfg_t cfg);
  flipped = 0;
  entry = 0;
  cfg = '0;
  if (ref_pending && (!ref_valid || ref_active[ref_ptr].frame_first)) begin
    ref_active = ref_new;
    ref_fig_active = ref_fig_new;
    ref_len = ref_new_len;
    ref_valid = 1;
    ref_pending = 0;
    flipped = 1;
    tb_shadow ^= 1;
    entry = 0;
  end else if (ref_valid) begin
    entry = ref_ptr;
  end else begin
    return 0;
  end
  cfg = ref_active[entry];
  ref_ptr = (entry + 1) % ref_len;
  return 1;
endfunction

function automatic logic [PORTS-1:0] unmasked_ports();
  logic [PORTS-1:0] ports;
  for (int p = 0; p < PORTS; p++) begin
    ports[p] = 0;
    for (int l = 0; l < LANES; l++) begin
      if (!mirror[CHAN_MASK0+16'(4*((p*LANES+l)/32))][(p*LANES+l)%32]) ports[p] = 1;
    end
  end
  return ports;
endfunction

// allocation monitor
always @(negedge clk) begin
  if (!rst_n) begin
    alloc_prev = '0;
  end else begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (ctl.ctx_allocated[c] && !alloc_prev[c]) begin
        int unsigned entry;
        bit flipped;
        event_cfg_t cfg;
        allocations++;
        expect_eq("allocated context", 64'(c), 64'(ref_next_ctx));
        expect_eq("allocation while a context waits", 64'(ref_waiting), 0);
        expect_eq("allocation of a busy context", 64'(ref_alloc[c]), 0);
        expect_eq("allocation of a context still in preparation", 64'(ref_prep_busy[c]), 0);
        if (!ref_take_next(entry, flipped, cfg)) $fatal(1, "allocation with no table");
        checks++;
        if (ctl.ctx_cfg[c] !== cfg) begin
          $fatal(1, "ctx_cfg[%0d] differs from entry %0d: got %h expected %h", c, entry,
                 ctl.ctx_cfg[c], cfg);
        end
        expect_eq("seq_index at allocation", 64'(ctl.ctx_run[c].seq_index), 64'(entry));
        expect_eq("triggered at allocation", 64'(ctl.ctx_run[c].triggered),
                  64'(alloc_bind_expected));
        ref_alloc[c] = 1;
        ref_trig[c] = 0;
        ref_end[c] = 0;
        ref_flip_of[c] = flipped;
        ref_entry_of[c] = entry;
        ref_cfg_of[c] = cfg;
        ref_fig_of[c] = ref_fig_active[entry];
        ref_waiting = 1;
        ref_waiting_ctx = c;
        note_restage();
        ref_next_ctx = (c + 1) % CONTEXTS;
        ref_prep_busy[c] = 1;
        prep_expect.push_back(c);
      end
      if (!ctl.ctx_allocated[c] && alloc_prev[c] && ref_alloc[c]) begin
        $fatal(1, "context %0d freed without a release", c);
      end
    end
    alloc_prev = ctl.ctx_allocated;
  end
end

// preparation seen by the unit, one at a time as hbf_geom runs them
always @(posedge clk) begin
  if (rst_n) begin
    if (ctl.prep_done) ref_prep_busy[prep_started_ctx] = 0;
    if (ctl.prep_start && ctl.prep_valid) prep_started_ctx = ctl.prep_ctx;
  end
end

// geometry model: takes every prepared context after a random wait and
// finishes it after another
always @(negedge clk) begin
  #1;
  ctl.prep_start = 1'b0;
  ctl.prep_done  = 1'b0;
  if (!rst_n) begin
    prep_running = 0;
  end else if (prep_running) begin
    if (prep_done_wait == 0) begin
      ctl.prep_done = 1'b1;
      prep_running  = 0;
    end else begin
      prep_done_wait--;
    end
  end else if (auto_prep && ctl.prep_valid) begin
    if (prep_wait == 0) begin
      if (prep_expect.size() == 0) $fatal(1, "prep_valid with no allocation");
      expect_eq("prep_ctx order", 64'(ctl.prep_ctx), 64'(prep_expect[0]));
      void'(prep_expect.pop_front());
      ctl.prep_start = 1'b1;
      prep_running = 1;
      prep_done_wait = $urandom_range(0, prep_done_max);
      prep_wait = $urandom_range(0, 6);
    end else begin
      prep_wait--;
    end
  end
end

// preparation driven by a test while auto_prep is off
task automatic prep_begin();
  @(negedge clk);
  #2;
  expect_eq("prep_valid before prep_start", 64'(ctl.prep_valid), 1);
  if (prep_expect.size() == 0) $fatal(1, "prep_valid with no allocation");
  expect_eq("prep_ctx order", 64'(ctl.prep_ctx), 64'(prep_expect[0]));
  void'(prep_expect.pop_front());
  ctl.prep_start = 1'b1;
endtask

task automatic prep_end();
  @(negedge clk);
  #2;
  ctl.prep_done = 1'b1;
endtask

task automatic wait_prep_idle();
  int unsigned limit = 400;
  do begin
    @(negedge clk);
    #2;
    limit--;
    if (limit == 0) $fatal(1, "preparation still busy after 400 cycles");
  end while (ctl.prep_valid || prep_running);
endtask

task automatic wait_waiting();
  int unsigned limit = 200;
  do begin
    @(negedge clk);
    #2;
    limit--;
    if (limit == 0) $fatal(1, "no allocation within 200 cycles");
  end while (!ref_waiting);
endtask

// every engine works through a context
task automatic engines_run(input int unsigned c, input logic [ENGINES-1:0] which = '1);
  @(negedge clk);
  #2;
  for (int e = 0; e < ENGINES; e++) begin
    if (which[e]) begin
      ctl.eng_ctx[e]  = ctx_t'(c);
      ctl.eng_busy[e] = 1'b1;
    end
  end
  @(negedge clk);
  #2;
  if (ref_newest_live && ref_newest == c && (&which)) ref_started = 1;
endtask

task automatic engines_leave(input int unsigned c);
  @(negedge clk);
  #2;
  for (int e = 0; e < ENGINES; e++) ctl.eng_ctx[e] = ctx_t'((c + 1) % CONTEXTS);
  ctl.eng_busy = '0;
  @(negedge clk);
  #2;
  if (ref_newest_live && ref_newest == c) ref_started = 1;
endtask

task automatic release_ctx(input int unsigned c);
  @(negedge clk);
  #2;
  ctl.release_valid = 1'b1;
  ctl.release_ctx = ctx_t'(c);
  ref_alloc[c] = 0;
  ref_trig[c] = 0;
  ref_end[c] = 0;
  if (ref_newest == c) ref_newest_live = 0;
  @(negedge clk);
  #2;
  ctl.release_valid = 1'b0;
  expect_eq("released context", 64'(ctl.ctx_allocated[c]), 0);
  expect_eq("released run state", 64'(ctl.ctx_run[c]), 0);
endtask

// The block times a trigger by its evt.core_trigger pulse, which must come
// at least 4 cycles after the start before and 2 cycles before its own.
task automatic pulse_core_trigger();
  @(negedge clk);
  #2;
  while (longint'(cycle) < last_start_cycle + 4) begin
    @(negedge clk);
    #2;
  end
  evt.core_trigger = 1'b1;
  pulse_cycle = longint'(cycle);
  pulse_ready = 1;
  @(negedge clk);
  #2;
  evt.core_trigger = 1'b0;
endtask

// one trigger, checked against the reference in the cycle after it
task automatic trigger(input row_t row, input logic [PORTS-1:0] missing,
                       input logic [PORTS-1:0] realigned, input bit aligned = 0,
                       input bit alloc_now = 0, input bit with_end = 0, input row_t end_row = '0,
                       input logic [PORTS-1:0] lost = '0);
  int unsigned count;
  int unsigned bound;
  bit binds;
  bit skip;
  bit flipped;
  bit invalid;
  bit end_prev;
  int unsigned prev;
  int unsigned entry;
  event_cfg_t cfg;
  figures_t fig;
  longint gap;
  longint engine_rule;
  longint prep_rule;
  longint delay;
  longint latency;
  bit held;
  bit consumed = 0;
  bit settled;
  reach_t reach_want;

  if (!aligned) begin
    pulse_core_trigger();
    @(negedge clk);
    #2;
  end
  if (!pulse_ready) $fatal(1, "trigger without an evt.core_trigger pulse");
  pulse_ready = 0;
  count = ref_triggers;
  ref_triggers++;
  prev = ref_newest;
  end_prev = ref_newest_live && !ref_end[prev];
  invalid = (|realigned) || (|(missing & unmasked_ports()));
  flipped = 0;
  bound = 0;
  if (ref_waiting) begin
    binds = 1;
    bound = ref_waiting_ctx;
    skip = ref_newest_live && !ref_started;
    flipped = ref_flip_of[bound];
    fig = ref_fig_of[bound];
  end else if (alloc_now) begin
    binds = 1;
    bound = ref_next_ctx;
    skip = ref_newest_live && !ref_started;
    alloc_bind_expected = 1;
    fig = (ref_pending && (!ref_valid || ref_active[ref_ptr].frame_first)) ? ref_fig_new[0] :
        ref_fig_active[ref_ptr];
  end else begin
    binds = 0;
    skip  = 1;
    consumed = ref_take_next(entry, flipped, cfg);
    fig = ref_fig_active[entry];
  end

  // hold-off test and update, also for a trigger that consumes its entry
  // without a context
  held = 0;
  latency = longint'(cycle) - pulse_cycle;
  if (binds || consumed) begin
    gap = hold_bound ? hold_min(pulse_cycle - hold_last, HOLD_GAP_MAX) : HOLD_GAP_MAX;
    engine_rule = hold_free_last - gap;
    prep_rule = hold_max(hold_free_before, hold_prep_done) + longint'(fig.prep) - gap;
    delay = hold_max(0, hold_max(engine_rule, prep_rule));
    held = delay > longint'(fig.headroom) || gap < hold_latest_start;
    if (held && binds) ref_hold_skips++;
    skip = skip || held;
    if (skip) begin
      longint start_limit = hold_min(gap + longint'(fig.change), HOLD_SKIP_MAX);
      longint prep_start = hold_max(hold_free_before, hold_prep_done);
      longint found = gap + latency - HOLD_SKIP_FOUND;
      longint prep_end;
      if (prep_start <= found) prep_end = prep_start + longint'(fig.prep);
      else prep_end = hold_max(found + longint'(fig.prep), prep_start + HOLD_SKIP_PREP);
      hold_prep_done = hold_min(hold_max(prep_end, gap + latency + HOLD_ALLOC), HOLD_SKIP_MAX);
      hold_free_before = hold_free_last;
      hold_free_last = hold_max(hold_free_last, start_limit);
      hold_latest_start = hold_free_last;
    end else begin
      hold_delay = delay;
      hold_free_before = engine_rule;
      hold_prep_done = hold_max(prep_rule, latency + HOLD_ALLOC);
      hold_free_last = delay + longint'(fig.engine);
      hold_latest_start = delay + longint'(fig.change);
      hold_last = pulse_cycle;
      hold_bound = 1;
    end
  end
  if (skip) ref_skips++;

  // a bound event brings its entry's reach, a skipped or consumed one none
  settled = stage_settled();
  if (binds) reach_want = skip ? '0 : reach_t'(fig.reach);
  else if (consumed) reach_want = '0;
  else reach_want = ref_reach;
  reach_busy = 1;
  expect_reach("reach_rows before a trigger", 64'(evt.reach_rows), 64'(ref_reach));

  evt.start = 1'b1;
  evt.start_row = row;
  evt.start_missing = missing;
  evt.start_realigned = realigned;
  evt.data_end = with_end;
  evt.data_end_row = end_row;
  evt.port_lost = lost;
  #1;
  expect_reach("reach_rows in the evt.start cycle", 64'(evt.reach_rows), 64'(ref_reach));
  @(negedge clk);
  #2;
  last_start_cycle = longint'(cycle);
  expect_reach(binds ? (skip ? "reach_rows of a skipped trigger" : "reach_rows of a bound trigger") :
               (consumed ? "reach_rows of a consumed entry" : "reach_rows of a trigger with no table"),
               64'(evt.reach_rows), 64'(reach_want));
  reach_checks++;
  ref_reach = reach_want;
  reach_busy = 0;
  note_event();
  if (consumed) begin
    // the consumed entry's loss timeout applies only if its staging copy was complete
    if (settled) begin
      ref_loss = cfg.loss_cycles;
      ref_loss_fs = cfg.fs_khz;
      ref_loss_set = 1;
    end else begin
      ref_loss_unknown = 1;
    end
    note_restage();
  end
  evt.start = 1'b0;
  evt.start_missing = '0;
  evt.start_realigned = '0;
  evt.data_end = 1'b0;
  evt.port_lost = '0;

  if (end_prev) begin
    expect_eq("previous end_valid", 64'(ctl.ctx_run[prev].end_valid), 1);
    expect_eq("previous end_row", 64'(ctl.ctx_run[prev].end_row),
              with_end ? 64'(end_row) : 64'(row));
    ref_end[prev] = 1;
    ref_end_row[prev] = with_end ? end_row : row;
  end else if (ref_newest_live && ref_end[prev]) begin
    expect_eq("end row kept", 64'(ctl.ctx_run[prev].end_row), 64'(ref_end_row[prev]));
  end
  if (ref_newest_live && (|(lost & unmasked_ports()))) begin
    expect_eq("loss with a trigger flags the older event", 64'(ctl.ctx_run[prev].invalid), 1);
  end
  if (alloc_now) begin
    alloc_bind_expected = 0;
    expect_eq("allocated with its trigger", 64'(ref_waiting && ref_waiting_ctx == bound), 1);
    flipped = ref_flip_of[bound];
  end
  if (binds) begin
    expect_eq("triggered", 64'(ctl.ctx_run[bound].triggered), 1);
    expect_eq("skipped", 64'(ctl.ctx_run[bound].skipped), 64'(skip));
    expect_eq("base", 64'(ctl.ctx_run[bound].base), 64'(row));
    expect_eq("trigger_count", 64'(ctl.ctx_run[bound].trigger_count), 64'(count[15:0]));
    expect_eq("invalid", 64'(ctl.ctx_run[bound].invalid), 64'(invalid));
    expect_eq("end_valid of a new event", 64'(ctl.ctx_run[bound].end_valid), 0);
    ref_trig[bound] = 1;
    ref_waiting = 0;
    ref_newest = bound;
    ref_newest_live = 1;
    ref_started = 0;
    ref_loss = ref_cfg_of[bound].loss_cycles;
    ref_loss_fs = ref_cfg_of[bound].fs_khz;
    ref_loss_set = 1;
    ref_loss_unknown = 0;
  end
  if (flipped) begin
    ref_swaps_done++;
    ref_swap_trigger = count;
  end
endtask

// shadow table writes; only words that changed are written again
task automatic write_entry(input int unsigned entry, input event_cfg_t ev);
  words_t w;
  w = pack_event(ev, entry);
  for (int i = 0; i < 16; i++) begin
    if (!bank_known[tb_shadow][entry] || bank_words[tb_shadow][entry][i] !== w[i]) begin
      write_ok(EVT_BASE + 16'(64 * entry + 4 * i), w[i]);
    end
  end
  bank_words[tb_shadow][entry] = w;
  bank_cfg[tb_shadow][entry]   = ev;
  bank_known[tb_shadow][entry] = 1;
endtask

task automatic wait_swap_idle(output logic [31:0] swap);
  int unsigned start = cycle;
  do begin
    read_reg(SWAP_STATUS, swap);
    if (cycle - start > 4_000_000) $fatal(1, "checker did not finish");
  end while (swap[0]);
endtask

// Checker verdicts that differ from the reference are listed with the case
// that met them and fail the run at its end, so that one run reports every
// case. Tests that need an accepted table still stop at a refusal.
localparam int unsigned FIGURE_CYCLES = 400;
localparam int unsigned FIGURE_LOAD_CYCLES = 4;

string case_name = "";
string verdict_misses[$];
logic [31:0] last_swap;
logic [31:0] last_check_span;
int unsigned last_bound;

task automatic expect_verdict(input string what, input logic [63:0] got, input logic [63:0] want);
  checks++;
  if (got !== want) begin
    verdict_misses.push_back($sformatf("%s: %s got %0d, expected %0d", case_name, what, got, want));
    $display("  MISMATCH %s", verdict_misses[$]);
  end
endtask

typedef struct {
  int unsigned index;
  int unsigned reason;
  int unsigned range_fail;
  int unsigned span_entries;
  int unsigned bound;
  int best;
  int unsigned best_entry;
} walk_ref_t;

// checker reference over the shadow copy: rules 1 to 9 first, then the span
// and lag rules over the entries before the first refused one, with the walk
// bound of the register manual
function automatic walk_ref_t walk_ref(input int unsigned length, input bit report);
  walk_ref_t w;
  int unsigned index;
  int unsigned reason;
  int unsigned walked;
  int unsigned range_fail;
  int unsigned span_entries;
  int unsigned bound;
  int best;
  int unsigned best_entry;
  index  = 0;
  reason = 0;
  if (length == 0 || length > 64) begin
    reason = 1;
  end else begin
    for (int i = 0; i < int'(length); i++) begin
      reason = check_event(bank_cfg[tb_shadow][i]);
      if (reason != 0) begin
        index = i;
        break;
      end
    end
  end
  walked = (reason == 0) ? length : index;
  range_fail = (reason == 0) ? length : ((reason == 1) ? 0 : index + 1);
  span_entries = walked;
  bound = 3 * length + 8;
  best = 0;
  best_entry = 0;
  for (int j = 0; j < int'(walked); j++) begin
    span_result_t r;
    int unsigned lines;
    r = span_ref(bank_words[tb_shadow][j]);
    lines = bank_cfg[tb_shadow][j].lines;
    bound += 1100 + 300 * lines + 26 * lines * r.checkpoints;
    if (r.check_span > best) begin
      best = r.check_span;
      best_entry = j;
    end
    if (r.reason != 0) begin
      if (report && r.stop_reason != r.reason) begin
        $display("  note: entry %0d breaks the lag rule at depth %0d before the span rule", j,
                 r.stop_depth);
      end
      index  = j;
      reason = r.reason;
      span_entries = j + 1;
      break;
    end
  end
  if (span_entries > 0) bound += FIGURE_CYCLES;
  w.index = index;
  w.reason = reason;
  w.range_fail = range_fail;
  w.span_entries = span_entries;
  w.bound = bound;
  w.best = best;
  w.best_entry = best_entry;
  return w;
endfunction

task automatic expect_check(input int unsigned length, output bit accepted);
  walk_ref_t w;
  logic [31:0] swap;
  logic [31:0] span_reg;
  w = walk_ref(length, 1);
  last_bound = w.bound;
  wait_swap_idle(swap);
  last_swap = swap;

  // the result is sampled one cycle after the last poll's handshake, and the
  // request takes effect two cycles after its own; the slack covers one poll
  checks++;
  if (ar_cycle + 1 - (swap_write_cycle + 2) > w.bound + 12) begin
    $fatal(1, "checker took %0d cycles for length %0d, bound %0d", ar_cycle - 1 - swap_write_cycle,
           length, w.bound);
  end
  accepted = (w.reason == 0);
  expect_verdict("swap result", 64'(swap[5:4]), accepted ? 64'd1 : 64'd2);
  expect_verdict("swap pending", 64'(swap[1]), 64'(accepted));
  if (!accepted) begin
    expect_verdict("refused index", 64'(swap[13:8]), 64'(w.index));
    expect_verdict("refused reason", 64'(swap[19:16]), 64'(w.reason));
  end
  check_walk_reads((length > 64) ? 0 : length, w.range_fail, w.span_entries);
  read_reg(CHECK_SPAN, span_reg);
  last_check_span = span_reg;
  expect_verdict("CHECK_SPAN value", 64'(span_reg[15:0]), 64'(w.best));
  expect_verdict("CHECK_SPAN entry", 64'(span_reg[21:16]), 64'(w.best_entry));
  span_checks++;

  if (accepted) begin
    for (int j = 0; j < int'(length); j++) bank_fig[j] = figures_ref(bank_words[tb_shadow][j]);
  end
  if (accepted && swap[5:4] == 2'd1) check_figures(length);

  // the testbench goes on with the design's verdict
  accepted = (swap[5:4] == 2'd1);
  if (!accepted) swap_checking = 0;
endtask

// The hold-off figures of every entry of an accepted table, read from the
// shadow copy while the swap is pending. With the block enabled the swap can
// take effect between the select and the reads, so the figures are compared
// only while it is disabled.
int unsigned figure_checks;
int unsigned figure_skips;

task automatic check_figures(input int unsigned length);
  if (mirror[CTRL][0]) begin
    figure_skips += length;
    return;
  end
  for (int j = 0; j < int'(length); j++) begin
    figures_t want;
    logic [31:0] engine;
    logic [31:0] headroom;
    logic [31:0] terms;
    logic [31:0] reach;
    logic [1:0] resp;
    want = bank_fig[j];
    write_ok(FIGURE_INDEX, FIGURE_SHADOW | 32'(j));
    repeat (FIGURE_LOAD_CYCLES) @(negedge clk);
    read_reg(FIGURE_ENGINE, engine);
    read_reg(FIGURE_HEADROOM, headroom);
    read_reg(FIGURE_TERMS, terms);
    axi_read(FIGURE_REACH, reach, resp);
    expect_verdict($sformatf("entry %0d engine time", j), 64'(engine), 64'(want.engine));
    expect_verdict($sformatf("entry %0d headroom", j), 64'(headroom), 64'(want.headroom));
    expect_verdict($sformatf("entry %0d preparation term", j), 64'(terms[11:0]), 64'(want.prep));
    expect_verdict($sformatf("entry %0d change time", j), 64'(terms[25:16]), 64'(want.change));
    expect_verdict($sformatf("entry %0d FIGURE_REACH response", j), 64'(resp), 64'(OKAY));
    expect_verdict($sformatf("entry %0d reach", j), 64'(reach), 64'(want.reach));
    figure_checks++;
  end
endtask
