module hbf_tb_prep_monitor (
    input logic clk,
    input logic rst_n,
    input logic prep_start,
    input logic prep_done,
    hbf_seed_if.engine seed
);

  import hbf_pkg::*;

  // Preparation time bound of the delay page: a fixed part and one seed job
  // per further line and per job of the other buffer, which are the re-seeds
  // of the running event.
  localparam int FIXED = 250;
  localparam int PER_JOB = 71;

  // buffer is set by the testbench before each preparation, and over and
  // checked are cleared by it at the start of the run
  int buffer;
  int other_jobs;
  int worst_slack;
  int over;
  int checked;

  int unsigned cycle;
  logic window;
  int start_cycle;
  int last_row_key;

  always @(posedge clk) cycle <= cycle + 1;

  // setup of every line against its own bound
  always @(posedge clk) begin
    if (!rst_n) begin
      window <= 1'b0;
    end else if (prep_start) begin
      window <= 1'b1;
      start_cycle <= int'(cycle);
      other_jobs <= 0;
      worst_slack <= FIXED;
      last_row_key <= -1;
    end else if (window) begin
      if (seed.setup_valid && int'(seed.setup_buf) == buffer) begin
        int line;
        int bound;
        line  = int'(seed.setup_slot) * ENGINES + int'(seed.setup_engine);
        bound = FIXED + PER_JOB * (line + other_jobs);
        if (bound - (int'(cycle) - start_cycle) < worst_slack) begin
          worst_slack <= bound - (int'(cycle) - start_cycle);
        end
        if (int'(cycle) - start_cycle > bound) begin
          $display("ERROR: setup of line %0d %0d cycles after prep_start, over its bound of %0d",
                   line, int'(cycle) - start_cycle, bound);
          over++;
        end
      end
      if (seed.wr_valid && int'(seed.wr_buf) != buffer) begin
        int key;
        key = int'(seed.wr_engine) * SLOTS + int'(seed.wr_slot);
        if (key != last_row_key) other_jobs <= other_jobs + 1;
        last_row_key <= key;
      end
      if (prep_done) window <= 1'b0;
    end
  end

  // whole preparation of an event
  function automatic void check_event(string name, int lines, int cycles);
    int bound;
    bound = FIXED + PER_JOB * (lines - 1 + other_jobs);
    checked++;
    $display(
        "%s: %0d lines prepared in %0d cycles, %0d other jobs, bound %0d, worst line slack %0d",
        name, lines, cycles, other_jobs, bound, worst_slack);
    if (cycles > bound) begin
      $display("ERROR: %s: preparation of %0d lines took %0d cycles, over its bound of %0d", name,
               lines, cycles, bound);
      over++;
    end
  endfunction

endmodule
