module hbf_tb_ctl_span_reduced;

  hbf_tb_ctl_span u_tb ();

endmodule
