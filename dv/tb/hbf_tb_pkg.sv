package hbf_tb_pkg;

  import hbf_pkg::*;

  // reference model
  import "DPI-C" function void hbf_model_init(
    int groups,
    int engines,
    int bank_words
  );
  import "DPI-C" function void hbf_model_core_reset();
  import "DPI-C" function void hbf_model_reg_write(
    int unsigned addr,
    int unsigned data
  );
  import "DPI-C" function int hbf_model_reg_okay(
    int unsigned addr,
    int is_write
  );
  import "DPI-C" function void hbf_model_reg_read(
    int unsigned addr,
    output int unsigned data,
    output int unsigned mask
  );
  import "DPI-C" function int hbf_model_swap_result(
    output int unsigned event_index,
    output int unsigned reason
  );
  import "DPI-C" function int hbf_model_swap_applied(int trigger_number);
  import "DPI-C" function void hbf_model_scene(
    int kind,
    int unsigned seed
  );
  import "DPI-C" function void hbf_model_scene_level(
    int amplitude,
    int noise_rms
  );
  import "DPI-C" function void hbf_model_scene_peak_limit(int codes);
  import "DPI-C" function void hbf_model_scene_pulse(
    int centre_khz,
    int bandwidth_percent
  );
  import "DPI-C" function int hbf_model_adc(
    int trigger_number,
    int channel,
    int k
  );
  import "DPI-C" function int hbf_model_event_index(int trigger_number);
  import "DPI-C" function int hbf_model_event_fs_khz(int trigger_number);
  import "DPI-C" function int hbf_model_event_rows(int trigger_number);
  import "DPI-C" function int hbf_model_event_lines(int trigger_number);
  import "DPI-C" function int hbf_model_event_spacing(int trigger_number);
  import "DPI-C" function int hbf_model_event_figures(
    int trigger_number,
    output int engine,
    output int headroom,
    output int prep,
    output int change
  );
  import "DPI-C" function int hbf_model_event_reach(int trigger_number);
  import "DPI-C" function int hbf_model_trigger_time(
    int trigger_number,
    longint cycle
  );
  import "DPI-C" function int hbf_model_trigger_latency(
    int trigger_number,
    int least,
    int most
  );
  import "DPI-C" function longint hbf_model_trigger_skip_cycle(int trigger_number);
  import "DPI-C" function int hbf_tb_sw_gather();
  import "DPI-C" function int hbf_model_trigger_seen(
    int trigger_number,
    int unsigned flags
  );
  import "DPI-C" function int hbf_model_trigger_holdoff(int trigger_number);
  import "DPI-C" function longint hbf_model_trigger_delay(int trigger_number);
  import "DPI-C" function longint hbf_model_trigger_ready(int trigger_number);
  import "DPI-C" function longint hbf_model_trigger_limit(int trigger_number);
  import "DPI-C" function void hbf_model_port_lost(
    int trigger_number,
    int port,
    int row
  );
  import "DPI-C" function void hbf_model_axi_error(
    int trigger_number,
    int is_write,
    longint unsigned addr
  );
  import "DPI-C" function void hbf_model_trigger(
    int trigger_number,
    int data_end_rows,
    int unsigned missing_ports,
    int unsigned flags
  );
  import "DPI-C" function void hbf_model_mem_write(
    longint unsigned addr,
    int unsigned data
  );
  import "DPI-C" function int unsigned hbf_model_mem_read(longint unsigned addr);
  import "DPI-C" function int hbf_model_expect_count();
  import "DPI-C" function void hbf_model_expect_get(
    int i,
    output longint unsigned addr,
    output int unsigned data,
    output int unsigned mask
  );
  import "DPI-C" function void hbf_model_expect_clear();
  import "DPI-C" function int hbf_model_frames_dropped();
  import "DPI-C" function int hbf_model_descriptors_written();
  import "DPI-C" function int hbf_model_line_length(
    int trigger_number,
    int line
  );
  import "DPI-C" function int unsigned hbf_model_line_flags(
    int trigger_number,
    int line
  );
  import "DPI-C" function int unsigned hbf_model_line_flags_open(
    int trigger_number,
    int line
  );
  import "DPI-C" function int hbf_model_delay_fixed(
    int trigger_number,
    int line,
    int channel,
    int depth
  );
  import "DPI-C" function real hbf_model_delay_exact(
    int trigger_number,
    int line,
    int channel,
    int depth
  );
  import "DPI-C" function int hbf_model_event_elements(input int trigger_number);
  import "DPI-C" function int hbf_model_weight(
    int trigger_number,
    int line,
    int channel,
    int depth
  );
  import "DPI-C" function real hbf_model_accuracy_db(
    int trigger_number,
    int first_depth,
    int depth_count
  );
  import "DPI-C" function int hbf_model_accuracy_parts(
    int trigger_number,
    int first_depth,
    int depth_count,
    output real peak,
    output real rms,
    output real total,
    output real delay_step,
    output real interpolator,
    output real fixed_point
  );
  import "DPI-C" function int hbf_model_accuracy_early(input int trigger_number);

  localparam int SCENE_POINTS = 0;
  localparam int SCENE_SPECKLE = 1;
  localparam int SCENE_LINE_POINTS = 3;
  localparam int unsigned TRIG_SKIPPED = 32'h1;
  localparam int unsigned TRIG_REALIGNED = 32'h2;
  localparam int unsigned TRIG_NO_CONTEXT = 32'h4;
  localparam realtime CLK_PERIOD_NS = 3.0;
  localparam int FRONT_SYNC_STAGES = 2;

  // what a trigger did, as the context probe saw it
  typedef enum int {
    OUTCOME_BOUND,
    OUTCOME_SKIPPED,
    OUTCOME_NO_CONTEXT
  } outcome_e;

  // The model binds an event to a trigger when it is first asked about it,
  // so samples before the first trigger are driven from a planned mark edge
  // once the sequence is written, and as zero before that.
  longint planned_mark = -1;

  // AFE reset control, a request counts frame cycles
  bit afe_release;
  int port_reset_request[PORTS];

  // marked ADC edge of every trigger, by trigger number
  longint trigger_mark[$];

  // Trigger held by each context, -1 when none, taken from the trigger
  // count that the context's run state holds. A trigger skipped with no
  // context bound then shifts no label. trigger_base is the trigger number
  // of count 0, the first trigger after the last core reset.
  int context_trigger[CONTEXTS];
  int trigger_base;

  // trigger outcomes by trigger number, and the triggers the rule left open
  // by a cycle
  outcome_e trigger_outcome[int];
  int skips_seen;
  int rule_open;

  // Skips of the backstop, which the hold-off does not predict, are an
  // error unless a test runs the DRAM slower than specified or outpaces the
  // contexts on purpose.
  bit backstop_allowed;

  // Core cycle of every trigger by trigger number, the edge that first
  // samples tx_trigger high. The block takes the trigger two cycles later
  // through its synchronizer, which drops out of every difference. The model
  // gets the cycle as the trigger rises, before the block has taken it.
  longint trigger_cycle[$];

  // core clock edge that first samples a level change at a given time; an
  // edge at the same instant samples the old level
  function automatic longint clk_edge_after(realtime stamp);
    longint stamp_ps = longint'(stamp * 1000.0);
    longint first_ps = longint'(CLK_PERIOD_NS * 500.0);
    longint period_ps = longint'(CLK_PERIOD_NS * 1000.0);
    if (stamp_ps < first_ps) return 0;
    return (stamp_ps - first_ps) / period_ps + 1;
  endfunction

  // Start latency of a trigger, from its time to its evt.start, which the
  // pins do not show. The mark's write pointer is first sampled at core
  // edge first, shows after the synchronizer, opens the gather window, and
  // evt.start follows the marked row. The register manual gives no exact
  // cycle for the read side of the FIFO, so the range allows one cycle
  // early and three late (a late synchronizer edge and up to two
  // registers), and assumes a batch with room.
  int latency_least[$];
  int latency_most[$];

  function automatic void note_rise(realtime stamp, realtime frame_edge);
    longint clk_edge = clk_edge_after(stamp);
    longint first = clk_edge_after(frame_edge);
    int nominal = int'(first + FRONT_SYNC_STAGES + hbf_tb_sw_gather() - (clk_edge + 1));
    int number = trigger_cycle.size();
    trigger_cycle.push_back(clk_edge);
    latency_least.push_back(nominal - 1);
    latency_most.push_back(nominal + 3);
    void'(hbf_model_trigger_time(number, clk_edge));
    void'(hbf_model_trigger_latency(number, nominal - 1, nominal + 3));
  endfunction

  // checks
  int errors;
  int checks;

  // delay monitor, errors in samples
  bit dly_check_enable;
  bit dly_accuracy_enable;
  int dly_latency = -1;
  longint dly_checks;
  longint dly_mismatches;
  longint dly_error_count;
  real dly_error_max;
  real dly_error_sum;
  real dly_error_abs_sum;

  function automatic void reset_contexts(int first_trigger);
    foreach (context_trigger[c]) context_trigger[c] = -1;
    trigger_base = first_trigger;
  endfunction

  function automatic void bind_context(int context_index, int unsigned trigger_count);
    context_trigger[context_index] = trigger_base + int'(trigger_count);
  endfunction

  // the model's predictions of later triggers follow the outcome at once
  function automatic void note_outcome(int number, outcome_e outcome);
    trigger_outcome[number] = outcome;
    if (outcome != OUTCOME_BOUND) skips_seen++;
    void'(hbf_model_trigger_seen(number, (outcome == OUTCOME_SKIPPED) ? TRIG_SKIPPED :
                                 (outcome == OUTCOME_NO_CONTEXT) ? TRIG_NO_CONTEXT : 0));
  endfunction

  function automatic int latest_trigger(longint adc_edge);
    for (int t = trigger_mark.size() - 1; t >= 0; t--) begin
      if (trigger_mark[t] <= adc_edge) return t;
    end
    return -1;
  endfunction

  // word that one channel's ADC converts on a given edge
  function automatic logic [SAMPLE_W-1:0] afe_word(int channel, longint adc_edge);
    int trigger_number;
    int value;

    trigger_number = latest_trigger(adc_edge);
    if (trigger_number >= 0) begin
      value = hbf_model_adc(trigger_number, channel, int'(adc_edge - trigger_mark[trigger_number]));
    end else if (planned_mark >= 0) begin
      value = hbf_model_adc(0, channel, int'(adc_edge - planned_mark));
    end else begin
      value = 0;
    end
    return SAMPLE_W'(value);
  endfunction

  function automatic void note_delay_error(real error);
    real magnitude = (error < 0.0) ? -error : error;
    dly_error_count++;
    dly_error_sum += error;
    dly_error_abs_sum += magnitude;
    if (magnitude > dly_error_max) dly_error_max = magnitude;
  endfunction

  // count and go on, so that one run shows every kind of mismatch
  function automatic void fail(string message);
    errors++;
    $display("%t ERROR %s", $realtime, message);
    if (errors >= 50) $fatal(1, "TEST FAILED: stopped after %0d errors", errors);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

endpackage
