package hbf_tb_table_pkg;

  import hbf_pkg::*;

  // one table word, held for one cycle from a falling edge
  task automatic write_table(virtual hbf_ctl_if ctl, ref logic clk, input table_e id,
                             input int index, input logic [31:0] data);
    @(negedge clk);
    ctl.tbl_valid = 1'b1;
    ctl.tbl_id = id;
    ctl.tbl_index = TBL_INDEX_W'(index);
    ctl.tbl_data = data;
    @(negedge clk);
    ctl.tbl_valid = 1'b0;
  endtask

endpackage
