module hbf_tb_ram_macros;

  hbf_tb_ram u_tb ();

endmodule
