module hbf_cov_regs
  import hbf_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic wr_stage,
    input logic [3:0] wr_page,
    input logic wr_reg_ok,
    input logic rd_stage,
    input logic [3:0] rd_page,
    input logic rd_reg_ok
);

  // accesses by page, as the decode functions see them
  function automatic logic on_page(input logic stage, input logic [3:0] page, input logic [3:0] want);
    return stage && page == want;
  endfunction

  logic [15:0] page_seen;
  logic other_page;

  always_comb begin
    for (int p = 0; p < 16; p++) begin
      page_seen[p] = on_page(wr_stage, wr_page, 4'(p)) || on_page(rd_stage, rd_page, 4'(p));
    end
    other_page = page_seen[PAGE_REGS] || (|page_seen[15:PAGE_EVENT+1]);
  end

  c_page_interp :
  cover property (@(posedge clk) disable iff (!rst_n) page_seen[PAGE_INTERP]);
  c_page_window :
  cover property (@(posedge clk) disable iff (!rst_n) page_seen[PAGE_WINDOW]);
  c_page_offset :
  cover property (@(posedge clk) disable iff (!rst_n) page_seen[PAGE_OFFSET]);
  c_page_probe :
  cover property (@(posedge clk) disable iff (!rst_n) page_seen[PAGE_PROBE]);
  c_page_iq :
  cover property (@(posedge clk) disable iff (!rst_n) page_seen[PAGE_IQ]);
  c_page_element :
  cover property (@(posedge clk) disable iff (!rst_n)
      page_seen[PAGE_ELEMENT_LO] || page_seen[PAGE_ELEMENT_HI]);
  c_page_event :
  cover property (@(posedge clk) disable iff (!rst_n) page_seen[PAGE_EVENT]);
  c_page_other :
  cover property (@(posedge clk) disable iff (!rst_n) other_page);

  // register page
  c_reg_mapped :
  cover property (@(posedge clk) disable iff (!rst_n)
      (wr_stage && wr_page == PAGE_REGS && wr_reg_ok) || (rd_stage && rd_page == PAGE_REGS && rd_reg_ok));
  c_reg_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n)
      (wr_stage && wr_page == PAGE_REGS && !wr_reg_ok) || (rd_stage && rd_page == PAGE_REGS && !rd_reg_ok));

endmodule
