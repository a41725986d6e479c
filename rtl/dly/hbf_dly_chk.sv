module hbf_dly_chk #(
    parameter int unsigned ENGINE_INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    input hbf_pkg::ctx_t cmd_ctx,
    input logic [hbf_pkg::SLOT_W-1:0] cmd_slot,
    input logic [hbf_pkg::GROUP_W-1:0] cmd_group,
    input hbf_pkg::depth_t cmd_depth,
    input logic out_valid,
    input logic seed_valid[2][hbf_pkg::SLOTS],
    input logic [hbf_geom_pkg::BLOCK_W-1:0] seed_block[2][hbf_pkg::SLOTS],
    input logic setup_valid[2][hbf_pkg::SLOTS],
    input logic done_write,
    input logic done_buf,
    input logic [hbf_pkg::SLOT_W-1:0] done_slot,
    input logic tx_write,
    input hbf_geom_pkg::tx_seed_t tx_next
);

  import hbf_pkg::*;
  import hbf_geom_pkg::*;

  localparam int unsigned REVISIT = 8;
  localparam int unsigned BLOCK_SHIFT = $clog2(SEED_BLOCK);

  // a tracked distance is the rounded root of its squared distance exactly
  // when its residual lies in this band
  function automatic logic resid_ok(input logic signed [RESID_W-1:0] resid,
                                    input logic [DIST_W-1:0] distance);
    if (distance == '0) begin
      return resid < 0 && resid >= -(RESID_W'(1) <<< (SQUARE_SHIFT - 2));
    end
    return resid >= 0 && resid < (RESID_W'({1'b0, distance}) <<< (SQUARE_SHIFT + 1));
  endfunction

  // out_of_reset[i] is set when the last i + 1 cycles were out of reset. A
  // command that meets a reset leaves the pipeline.
  logic [DLY_LAT-1:0] out_of_reset;

  hbf_reset_history #(
      .CYCLES(DLY_LAT)
  ) u_reset_history (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_of_reset(out_of_reset)
  );

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> ##DLY_LAT out_valid)
  else $error("hbf_dly: no result DLY_LAT cycles after a command");

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_of_reset[DLY_LAT-1] && $past(cmd_valid, DLY_LAT))
  else $error("hbf_dly: result without a command");

  a_seed_present :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && cmd_depth[BLOCK_SHIFT-1:0] == '0 |->
      seed_valid[cmd_ctx[0]][cmd_slot] &&
      seed_block[cmd_ctx[0]][cmd_slot] == BLOCK_W'(cmd_depth >> BLOCK_SHIFT))
  else $error("hbf_dly: seed sample without its seeds");

  a_setup_present :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid |-> setup_valid[cmd_ctx[0]][cmd_slot])
  else $error("hbf_dly: command without line setup");

  a_seed_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_write |-> !seed_valid[done_buf][done_slot])
  else $error("hbf_dly: seeds replaced before they were loaded");

  a_tx_state_exact :
  assert property (@(posedge clk) disable iff (!rst_n) tx_write && !tx_next.plane |-> resid_ok(
      tx_next.resid, tx_next.distance
  ))
  else $error("hbf_dly: transmit distance is not the rounded root");

  for (genvar gap = 1; gap < REVISIT; gap++) begin : g_revisit
    a_revisit :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmd_valid && out_of_reset[gap-1] && $past(cmd_valid, gap)
        |-> {cmd_slot, cmd_group} != $past({cmd_slot, cmd_group}, gap))
    else $error("hbf_dly: state revisited within %0d cycles", gap);
  end

endmodule
