package hbf_tb_seq_pkg;

  import hbf_pkg::*;

  import "DPI-C" function int hbf_model_line_setup(
    int trigger_number,
    int line,
    int field
  );

  import "DPI-C" function int hbf_model_event_span(int entry);
  import "DPI-C" function int hbf_model_event_check(
    int entry,
    output int lag,
    output int room
  );
  import "DPI-C" function int hbf_model_irq();

  localparam int SETUP_FIRST_BOUND = 1;
  localparam int IDLE_LIMIT = 64;
  localparam int HISTORY_CYCLES = 200_000;

  typedef struct {
    longint cycle;
    row_t row;
  } commit_t;

  // marked rows in trigger order, and the cycle and time each was seen
  row_t start_row[$];
  longint start_cycle[$];
  realtime start_time[$];

  // the most advanced committed row of any ring interface, by cycle
  commit_t commits[$];
  bit commit_known;

  // event-switch idle cycles per trigger, the worst engine
  bit idle_enable;
  int idle_worst[int];
  int idle_engines[int];
  int idle_early;

  // one event of a sequence, in the units of the event table
  typedef struct {
    int probe;
    int tx_mode;
    int lines;
    int samples;
    int fs_khz;
    int sound_mps;
    int fnum;
    int dir_cos;
    int line_pos0;
    int line_pos_step;
    int steer0;
    int steer_step;
    int tx_origin_x;
    int tx_source_x;
    int tx_source_z;
    int tx_angle;
    int out_iq;
    int decim;
    int iq_taps;
    int iq_set;
    int nco_step;
    int iq_shift;
    int rf_shift;
    int angle;
    int angles;
    int line_base;
    int frame_first;
    int frame_last;
    int centre_khz;
  } event_plan_t;

  // Scalars only: Verilator solves each call with an SMT solver, and arrays
  // with size constraints are not handled.
  class hbf_tb_event_draw;
    int engines = ENGINES;
    int max_samples = 512;
    int rate_limit_khz = 40984;

    rand int unsigned probe;
    rand int unsigned tx_mode;
    rand int unsigned fs_khz;
    rand int unsigned per_engine;
    rand int unsigned lines;
    rand int unsigned samples;
    rand int unsigned fnum;
    rand int unsigned out_iq;
    rand int unsigned decim;
    rand int unsigned iq_taps;
    rand int unsigned iq_set;
    rand int unsigned centre_khz;
    rand int unsigned sound_mps;
    rand int unsigned dir_cos;
    rand int unsigned position;
    rand int unsigned spread;
    rand int steer_tenths;
    rand int unsigned depth_mm;

    constraint c_legal {
      probe < 3;
      tx_mode < 3;
      fs_khz inside {[10000 : 40000]};
      per_engine inside {[1 : 4]};
      per_engine * fs_khz <= rate_limit_khz;
      lines inside {[1 : 32]};
      lines <= per_engine * engines;
      lines > (per_engine - 1) * engines;
      samples inside {[64 : max_samples]};
      fnum inside {[16 : 128]};
      out_iq < 2;
      decim inside {[1 : 16]};
      iq_taps inside {[1 : 64]};
      iq_set < 4;
      centre_khz inside {[1000 : 15000]};
      4 * centre_khz < fs_khz;
      sound_mps inside {[1450 : 1620]};
      dir_cos inside {[8192 : 30000]};
      position <= 100;
      spread <= 100;
      steer_tenths inside {[-200 : 200]};
      depth_mm inside {[8 : 60]};
    }
  endclass

  // Testbench settings around one table. Per-port values are filled in
  // post_randomize from the drawn limit, for the reason above.
  class hbf_tb_bench_draw;
    rand int unsigned axil_gap;
    rand int unsigned latency_cycles;
    rand int unsigned awready_low_pct;
    rand int unsigned wready_low_pct;
    rand int unsigned arready_low_pct;
    rand int unsigned rvalid_low_pct;
    rand int unsigned bvalid_low_pct;
    rand int unsigned low_run_max;
    rand int unsigned skew_limit_ps;
    rand int unsigned phase_ps;
    int unsigned skew_ps[PORTS];

    constraint c_legal {
      axil_gap <= 6;
      latency_cycles inside {[20 : 250]};
      awready_low_pct <= 40;
      wready_low_pct <= 60;
      arready_low_pct <= 40;
      rvalid_low_pct <= 40;
      bvalid_low_pct <= 40;
      low_run_max inside {[1 : 4]};
      skew_limit_ps <= 3600;
      phase_ps < 3000;
    }

    function void post_randomize();
      foreach (skew_ps[p]) skew_ps[p] = $urandom_range(skew_limit_ps, 0);
    endfunction
  endclass

  function automatic int row_diff(row_t a, row_t b);
    return int'($signed(ROW_W'(a - b)));
  endfunction

  function automatic void note_start(row_t row, longint cycle, realtime stamp);
    start_row.push_back(row);
    start_cycle.push_back(cycle);
    start_time.push_back(stamp);
  endfunction

  function automatic void note_commit(row_t row, longint cycle);
    if (commit_known && row_diff(row, commits[$].row) <= 0) return;
    commit_known = 1'b1;
    commits.push_back('{cycle: cycle, row: row});
    while (commits.size() > 2 && commits[1].cycle < cycle - HISTORY_CYCLES) void'(commits.pop_front());
  endfunction

  // first cycle at which the committed row reached a row, -1 if not yet
  function automatic longint commit_cycle(row_t row);
    foreach (commits[i]) if (row_diff(commits[i].row, row) >= 0) return commits[i].cycle;
    return -1;
  endfunction

  function automatic void note_idle(int trigger_number, int cycles);
    if (!idle_worst.exists(trigger_number) || cycles > idle_worst[trigger_number])
      idle_worst[trigger_number] = cycles;
    idle_engines[trigger_number] = idle_engines.exists(trigger_number) ?
        idle_engines[trigger_number] + 1 : 1;
  endfunction

endpackage
