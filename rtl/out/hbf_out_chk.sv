module hbf_out_chk
  import hbf_pkg::*;
  import hbf_out_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic arvalid,
    input logic arready,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic awvalid,
    input logic awready,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic wvalid,
    input logic wready,
    input logic wlast,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic rvalid,
    input logic rready,
    input logic rlast,
    input logic bvalid,
    input logic bready,
    input logic [COUNT_W-1:0] reads_out,
    input logic [COUNT_W-1:0] writes_out,
    input logic read_issue,
    input out_slot_t pass_slot,
    input slot_ptr_t pass_ptr,
    input slot_ptr_t b_ptr,
    input slot_ptr_t fill_ptr,
    input slot_ptr_t aw_ptr,
    input slot_ptr_t w_ptr,
    input slot_ptr_t commit_ptr,
    input logic [BLOCK_ADDR_W-1:0] slot_addr[OUT_SLOTS],
    input logic [BEAT_W-1:0] r_beat,
    input logic release_valid,
    input logic desc_written
);

  // committed slots without a write response, and those older than the read
  logic [OUT_SLOTS-1:0] older_match;
  slot_ptr_t live_count;
  slot_ptr_t pass_age;
  slot_ptr_t age;

  always_comb begin
    live_count = commit_ptr - b_ptr;
    pass_age = pass_ptr - b_ptr;
    for (int i = 0; i < OUT_SLOTS; i++) begin
      age = slot_ptr_t'(out_slot_t'(out_slot_t'(i) - b_ptr[OUT_SLOT_W-1:0]));
      older_match[i] = age < live_count && age < pass_age &&
          slot_addr[i] == slot_addr[pass_slot];
    end
  end

  a_hazard :
  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> older_match == '0);

  a_pass_committed :
  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> pass_age < live_count);

  a_reads_limit :
  assert property (@(posedge clk) disable iff (!rst_n) reads_out <= COUNT_W'(MAX_READS));

  a_writes_limit :
  assert property (@(posedge clk) disable iff (!rst_n) writes_out <= COUNT_W'(MAX_WRITES));

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_ptr_t'(fill_ptr - b_ptr) <= slot_ptr_t'(OUT_SLOTS) &&
      slot_ptr_t'(aw_ptr - b_ptr) <= slot_ptr_t'(fill_ptr - b_ptr) &&
      slot_ptr_t'(w_ptr - b_ptr) <= slot_ptr_t'(aw_ptr - b_ptr));

  // AXI handshakes
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wlast
  ));

  a_rlast_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      rvalid && rready |-> rlast == (r_beat == BEAT_W'(BEATS - 1)));

  a_read_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && rready |-> reads_out != '0);

  a_write_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && bready |-> writes_out != '0);

  // no AXI valid or ready is high in a cycle with rst_n low, the first one
  // included, and nothing moves in the cycle after a reset cycle
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !arvalid && !awvalid && !wvalid && !rready && !bready);

  a_reset_status_quiet :
  assert property (@(posedge clk) !rst_n |=> !arvalid && !awvalid && !wvalid && !rready && !bready &&
      !release_valid && !desc_written);

endmodule
