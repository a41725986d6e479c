module hbf_tb_ctx_probe
  import hbf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic [CONTEXTS-1:0] allocated,
    input ctx_run_t run[CONTEXTS],
    input ctx_t eng_ctx[ENGINES],
    input logic [ENGINES-1:0] eng_busy,
    input logic prep_done
);

  // staging an entry takes 14 cycles after an allocation; a few more are
  // left open because the copy may start a cycle or two after it
  localparam int STAGE_CYCLES = 14;
  localparam int STAGE_OPEN = 4;
  localparam int HISTORY = 64;

  typedef enum int {
    NO,
    YES,
    OPEN
  } verdict_e;

  // the state a trigger meets at one clock edge, and the binding seen after it
  typedef struct {
    realtime stamp;
    bit enable;
    int waiting;
    int newest;
    bit pending;
    logic [ENGINES-1:0] started;
    int next;
    bit next_free;
    verdict_e prepared;
    verdict_e staged;
    verdict_e allocatable;
    int bound;
    bit bound_skipped;
    int bound_count;
    row_t bound_base;
  } snapshot_t;

  snapshot_t history[HISTORY];
  longint cycle;
  int evaluated;

  logic [CONTEXTS-1:0] was_allocated;
  logic [CONTEXTS-1:0] was_bound;
  ctx_t previous_ctx[ENGINES];
  logic [ENGINES-1:0] started;
  int newest;
  int next;
  int allocations;
  int preps_done;
  int allocation_index[CONTEXTS];
  longint last_allocation;
  longint prep_done_cycle;

  function automatic bit is_bound(int c);
    return allocated[c] && (run[c].triggered || run[c].skipped);
  endfunction

  function automatic verdict_e both(verdict_e a, verdict_e b);
    if (a == NO || b == NO) return NO;
    if (a == OPEN || b == OPEN) return OPEN;
    return YES;
  endfunction

  always @(posedge clk) begin
    snapshot_t now;
    cycle++;
    if (!rst_n) begin
      was_allocated = '0;
      was_bound = '0;
      started = '0;
      newest = -1;
      next = 0;
      allocations = 0;
      preps_done = 0;
      last_allocation = cycle;
      prep_done_cycle = -1;
      foreach (allocation_index[c]) allocation_index[c] = -1;
      foreach (previous_ctx[e]) previous_ctx[e] = eng_ctx[e];
    end else begin
      now.stamp = $realtime;
      now.enable = enable;
      now.waiting = -1;
      now.bound = -1;
      now.bound_skipped = 1'b0;
      now.bound_count = 0;
      now.bound_base = '0;
      now.prepared = NO;
      now.staged = NO;

      // allocations, preparations and bindings seen at this edge
      for (int c = 0; c < CONTEXTS; c++) begin
        if (allocated[c] && !was_allocated[c]) begin
          allocation_index[c] = allocations;
          allocations++;
          next = (c + 1) % CONTEXTS;
          last_allocation = cycle;
        end
        if (is_bound(c)) hbf_tb_pkg::bind_context(c, int'(run[c].trigger_count));
        if (is_bound(c) && !was_bound[c]) begin
          if (now.bound >= 0) hbf_tb_pkg::fail($sformatf("contexts %0d and %0d bound at once", now.bound, c));
          now.bound = c;
          now.bound_skipped = run[c].skipped;
          now.bound_count = int'(run[c].trigger_count);
          now.bound_base = run[c].base;
          newest = c;
          started = '0;
        end
        if (allocated[c] && !run[c].triggered && !run[c].skipped) now.waiting = c;
        was_allocated[c] = allocated[c];
        was_bound[c] = is_bound(c);
      end
      if (prep_done) begin
        preps_done++;
        prep_done_cycle = cycle;
      end

      // An engine has started the newest context when it shows it busy or
      // moves away from it.
      for (int e = 0; e < ENGINES; e++) begin
        if (newest >= 0 && (eng_ctx[e] == ctx_t'(newest) && eng_busy[e] ||
                            previous_ctx[e] == ctx_t'(newest) && eng_ctx[e] != ctx_t'(newest)))
          started[e] = 1'b1;
        previous_ctx[e] = eng_ctx[e];
      end
      now.newest = newest;
      now.started = started;
      now.pending = newest >= 0 && allocated[newest] && !(&started);

      // allocation conditions apart from the wait
      now.next = next;
      now.next_free = !allocated[next];
      if (allocation_index[next] < 0 || preps_done > allocation_index[next] + 1) now.prepared = YES;
      else if (preps_done == allocation_index[next] + 1)
        now.prepared = (prep_done_cycle == cycle) ? OPEN : YES;
      if (cycle - last_allocation > STAGE_CYCLES + STAGE_OPEN) now.staged = YES;
      else if (cycle - last_allocation >= STAGE_CYCLES) now.staged = OPEN;
      now.allocatable = both(now.next_free ? YES : NO, both(now.prepared, now.staged));
      history[cycle%HISTORY] = now;

      // judge every trigger once the edge after it has been seen
      while (evaluated < hbf_tb_seq_pkg::start_time.size() &&
             hbf_tb_seq_pkg::start_time[evaluated] < $realtime - 1.0) begin
        judge(evaluated);
        evaluated++;
      end
    end
  end

  function automatic snapshot_t at(realtime stamp, output bit found);
    found = 1'b0;
    foreach (history[i]) begin
      if (history[i].stamp == stamp) begin
        found = 1'b1;
        return history[i];
      end
    end
    return history[0];
  endfunction

  // Outcome of a trigger against the rule of the register page: bound when
  // a context waits or can be allocated, skipped as well when the newest
  // event has not been started by every engine, and consumed with no
  // context when none can be bound.
  function automatic void judge(int number);
    realtime stamp = hbf_tb_seq_pkg::start_time[number];
    snapshot_t ahead;
    snapshot_t next_state;
    bit found_ahead;
    bit found_next;
    verdict_e bindable;
    hbf_tb_pkg::outcome_e outcome;
    bit allowed;
    bit held;
    string state;

    ahead = at(stamp, found_ahead);
    next_state = at(stamp + hbf_tb_pkg::CLK_PERIOD_NS, found_next);
    if (!found_ahead || !found_next) begin
      hbf_tb_pkg::fail($sformatf("trigger %0d: no context state kept for its start", number));
      return;
    end
    if (!ahead.enable) return;

    if (next_state.bound < 0) outcome = hbf_tb_pkg::OUTCOME_NO_CONTEXT;
    else if (next_state.bound_skipped) outcome = hbf_tb_pkg::OUTCOME_SKIPPED;
    else outcome = hbf_tb_pkg::OUTCOME_BOUND;
    hbf_tb_pkg::note_outcome(number, outcome);

    // a hold-off skip is predicted by the model from the trigger cycles
    held = hbf_tb_pkg::hbf_model_trigger_holdoff(number) == 1;
    bindable = (ahead.waiting >= 0) ? YES : ahead.allocatable;
    case (outcome)
      hbf_tb_pkg::OUTCOME_BOUND: allowed = bindable != NO && !ahead.pending && !held;
      hbf_tb_pkg::OUTCOME_SKIPPED: allowed = bindable != NO && (ahead.pending || held);
      default: allowed = bindable != YES;
    endcase
    if (bindable == OPEN) hbf_tb_pkg::rule_open++;

    state = $sformatf(
        "waiting %0d, newest %0d pending %0b started 0x%0h, next %0d free %0b prepared %s staged %s, hold-off %0b",
        ahead.waiting, ahead.newest, ahead.pending, ahead.started, ahead.next,
        ahead.next_free, ahead.prepared.name(), ahead.staged.name(), held);
    hbf_tb_pkg::check(allowed, $sformatf("trigger %0d: %s, which the trigger rule forbids (%s)", number,
                                         outcome.name(), state));
    if (next_state.bound >= 0) begin
      hbf_tb_pkg::check(next_state.bound_count == ((number - hbf_tb_pkg::trigger_base) & 16'hffff), $sformatf(
                        "trigger %0d: context %0d holds trigger count %0d", number, next_state.bound,
                        next_state.bound_count));
      hbf_tb_pkg::check(next_state.bound_base == hbf_tb_seq_pkg::start_row[number], $sformatf(
                        "trigger %0d: context %0d base %0d, marked row %0d", number, next_state.bound,
                        next_state.bound_base, hbf_tb_seq_pkg::start_row[number]));
    end
    if (outcome != hbf_tb_pkg::OUTCOME_BOUND)
      $display("%t trigger %0d: %s (%s)", $realtime, number, outcome.name(), state);
  endfunction

endmodule
