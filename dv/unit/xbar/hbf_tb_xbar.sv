module hbf_tb_xbar;

  // the store bench at a size with fewer engines than groups
  hbf_tb_store u_bench ();

endmodule
