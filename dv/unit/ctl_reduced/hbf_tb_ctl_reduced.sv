module hbf_tb_ctl_reduced;

  timeunit 1ns; timeprecision 100ps;

  hbf_tb_ctl u_tb ();

endmodule
