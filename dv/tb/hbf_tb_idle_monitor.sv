module hbf_tb_idle_monitor
  import hbf_pkg::*;
#(
    parameter int unsigned ENGINE_INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    hbf_dly_if.dly dly
);

  longint cycle;
  longint last_command = -1;
  int current_trigger = -1;

  // The first command of a context is the first line-sample of the engine's
  // slot 0. The engine was due to start it once the previous context's last
  // frame had ended and the ring held the sample's first bound or its known
  // end. The cycles of a frame after its last group are padding at the
  // reduced size and are not counted.
  // declared without an initializer, which a static block would run once
  always @(posedge clk) begin
    int trigger_number;
    cycle++;
    if (!rst_n) begin
      last_command = -1;
      current_trigger = -1;
    end else if (dly.cmd_valid) begin
      trigger_number = hbf_tb_pkg::context_trigger[dly.cmd_ctx];
      if (trigger_number != current_trigger && trigger_number >= 0) begin
        if (hbf_tb_seq_pkg::idle_enable && last_command >= 0) note(trigger_number);
        current_trigger = trigger_number;
      end
      last_command = cycle;
    end
  end

  function automatic void note(int trigger_number);
    int line = int'(dly.cmd_slot) * ENGINES + ENGINE_INDEX;
    int bound;
    longint ready;
    longint end_ready;
    longint due;
    int idle;

    if (trigger_number >= hbf_tb_seq_pkg::start_row.size()) begin
      hbf_tb_pkg::fail($sformatf("engine %0d: trigger %0d runs before its marked row was seen",
                                 ENGINE_INDEX, trigger_number));
      return;
    end
    if (dly.cmd_depth != 0 || dly.cmd_slot != 0)
      hbf_tb_pkg::fail($sformatf("engine %0d: trigger %0d starts at slot %0d depth %0d",
                                 ENGINE_INDEX, trigger_number, dly.cmd_slot, dly.cmd_depth));

    bound = hbf_tb_seq_pkg::hbf_model_line_setup(trigger_number, line,
                                                  hbf_tb_seq_pkg::SETUP_FIRST_BOUND);
    ready = hbf_tb_seq_pkg::commit_cycle(
        row_t'(hbf_tb_seq_pkg::start_row[trigger_number] + row_t'(bound)));

    // The next trigger sets the end row, and a known end makes the sample
    // ready once the rows before it are committed, even short of the bound.
    if (trigger_number + 1 < hbf_tb_seq_pkg::start_row.size() &&
        trigger_number + 1 < hbf_tb_seq_pkg::start_cycle.size()) begin
      end_ready = hbf_tb_seq_pkg::commit_cycle(hbf_tb_seq_pkg::start_row[trigger_number+1]);
      if (end_ready >= 0 && hbf_tb_seq_pkg::start_cycle[trigger_number+1] + 1 > end_ready)
        end_ready = hbf_tb_seq_pkg::start_cycle[trigger_number+1] + 1;
      if (end_ready >= 0 && (ready < 0 || end_ready < ready)) ready = end_ready;
    end
    if (ready < 0) begin
      hbf_tb_seq_pkg::idle_early++;
      return;
    end
    due = last_command + FRAME_CYCLES - GROUPS + 1;
    if (ready > due) due = ready;
    if (hbf_tb_seq_pkg::start_cycle[trigger_number] > due)
      due = hbf_tb_seq_pkg::start_cycle[trigger_number];
    idle = int'(cycle - due);
    if (idle < 0) idle = 0;
    hbf_tb_seq_pkg::note_idle(trigger_number, idle);
  endfunction

endmodule
