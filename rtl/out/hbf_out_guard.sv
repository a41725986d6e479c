module hbf_out_guard
  import hbf_pkg::*;
  import hbf_out_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [AXI_ADDR_W-1:0] fb_base,
    input logic [31:0] fb_slot_stride,
    input logic [23:0] fb_line_stride,
    input logic [AXI_ADDR_W-1:0] desc_base,
    input fill_meta_t data_stage,
    input job_kind_e data_kind,
    input block_t data_block,
    input entry_t data_entry,
    input line_index_t data_line_index,
    input logic [BLOCK_ADDR_W-1:0] slot_addr[OUT_SLOTS],
    input slot_ptr_t b_ptr,
    input slot_ptr_t pass_ptr,
    input logic [BLOCK_ADDR_W-1:0] pass_addr,
    output fill_meta_t commit,
    output logic [BLOCK_ADDR_W-1:0] commit_addr,
    output logic pass_blocked
);

  fill_meta_t offset_stage_q;
  fill_meta_t sum_stage_q;
  fill_meta_t commit_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_stage_q <= '0;
      sum_stage_q <= '0;
      commit_q <= '0;
    end else begin
      offset_stage_q <= data_stage;
      sum_stage_q <= offset_stage_q;
      commit_q <= sum_stage_q;
    end
  end

  // block address
  logic [  AXI_ADDR_W-1:0] base_q;
  logic [  AXI_ADDR_W-1:0] slot_offset_q;
  logic [  AXI_ADDR_W-1:0] line_offset_q;
  logic [  AXI_ADDR_W-1:0] block_offset_q;
  logic [  AXI_ADDR_W-1:0] sum_frame_q;
  logic [  AXI_ADDR_W-1:0] sum_line_q;
  logic [BLOCK_ADDR_W-1:0] address_q;

  always_ff @(posedge clk) begin
    if (data_kind == JOB_DESC) begin
      base_q <= desc_base;
      slot_offset_q <= AXI_ADDR_W'(data_entry) << BLOCK_SHIFT;
      line_offset_q <= '0;
    end else begin
      base_q <= fb_base;
      slot_offset_q <= AXI_ADDR_W'(data_entry) * AXI_ADDR_W'(fb_slot_stride);
      line_offset_q <= AXI_ADDR_W'(data_line_index) * AXI_ADDR_W'(fb_line_stride);
    end
    if (data_kind == JOB_DATA) begin
      block_offset_q <= (AXI_ADDR_W'(data_block) + 1'b1) << BLOCK_SHIFT;
    end else begin
      block_offset_q <= '0;
    end
    sum_frame_q <= base_q + slot_offset_q;
    sum_line_q  <= line_offset_q + block_offset_q;
    address_q   <= BLOCK_ADDR_W'((sum_frame_q + sum_line_q) >> BLOCK_SHIFT);
  end

  assign commit = commit_q;
  assign commit_addr = address_q;

  // A compounding read is held while a slot older than its own still holds
  // its block. Slots from b_ptr up to the read pass are committed and still
  // wait for their write response, so the slot age alone marks them live.
  out_slot_t b_slot;
  out_slot_t pass_age;
  logic [OUT_SLOTS-1:0] older_match;

  assign b_slot   = b_ptr[OUT_SLOT_W-1:0];
  assign pass_age = out_slot_t'(pass_ptr - b_ptr);

  always_comb begin
    for (int i = 0; i < OUT_SLOTS; i++) begin
      older_match[i] = out_slot_t'(out_slot_t'(i) - b_slot) < pass_age && slot_addr[i] == pass_addr;
    end
  end

  assign pass_blocked = |older_match;

endmodule
