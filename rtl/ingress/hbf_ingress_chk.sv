module hbf_ingress_chk
  import hbf_pkg::*;
  import hbf_ingress_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [      PORTS-1:0] head_valid,
    input logic [      PORTS-1:0] head_pop,
    input logic [      PORTS-1:0] core_run,
    input logic                   row_valid,
    input logic [      PORTS-1:0] row_present,
    input logic [BLOCK_ROW_W-1:0] row_slot,
    input logic                   batch_room,

    input logic            take,
    input logic [BANK_W:0] count,
    input row_t            first_row,

    input logic             start,
    input row_t             start_row,
    input logic             data_end,
    input row_t             data_end_row,
    input logic [PORTS-1:0] admitted,

    input reach_t                                             reach_rows,
    input logic   [PORTS-1:0][$clog2(AFE_FIFO_DEPTH + 1)-1:0] fill,
    input logic   [PORTS-1:0]                                 rows_in,
    input logic   [PORTS-1:0][                           7:0] idle_count
);

  row_t rows_popped;
  row_t rows_landed;
  logic row_staged;

  // set when the last cycle was out of reset, because nothing is registered
  // from a cycle in reset
  logic out_of_reset;

  hbf_reset_history u_reset_history (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_of_reset(out_of_reset)
  );

  // own count of rows popped and of rows that reached the batch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows_popped <= '0;
      rows_landed <= '0;
      row_staged  <= 1'b0;
    end else begin
      rows_popped <= rows_popped + ROW_W'(row_valid);
      row_staged  <= row_valid;
      rows_landed <= rows_landed + ROW_W'(row_staged);
    end
  end

  // fifo heads
  a_pop_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n) (head_pop & ~head_valid) == '0);

  a_row_from_running_ports :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> (row_present & ~core_run) == '0);

  a_row_has_port :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> row_present != '0);

  a_present_popped :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> (row_present & ~head_pop) == '0);

  // batch
  a_slot_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> row_slot == rows_popped[BLOCK_ROW_W-1:0]);

  a_row_needs_room :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> batch_room);

  a_batch_limit :
  assert property (@(posedge clk) disable iff (!rst_n) count <= (BANK_W + 1)'(BATCH_ROWS));

  a_batch_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) first_row + ROW_W'(count) == rows_landed);

  a_take_clears :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> count <= 1);

  // events
  a_start_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> out_of_reset && start_row == $past(rows_popped));

  a_data_end_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_end |-> out_of_reset && data_end_row == $past(rows_popped));

  a_data_end_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_end |-> out_of_reset && $past(admitted) == '0);

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    a_held_port_leaves :
    assert property (@(posedge clk) disable iff (!rst_n) admitted[p] && !core_run[p] |=> !admitted[p]);

    // fill
    a_fill_is_head :
    assert property (@(posedge clk) disable iff (!rst_n) head_valid[p] == (fill[p] != '0));

    a_fill_in_depth :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(fill[p]) <= AFE_FIFO_DEPTH);

    // a discard lowers the count of delivered entries and is left out here,
    // because only the trigger spacing keeps it from changing the choice
    a_choice_near_restart :
    assert property (@(posedge clk) disable iff (!rst_n)
        admitted[p] && rows_in[p] != $past(rows_in[p])
        && !$past(head_pop[p] && !(row_valid && row_present[p]), 2)
        |-> idle_count[p] <= 2);
  end

  a_reach_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && reach_rows != $past(reach_rows) |-> $past(start));

endmodule
