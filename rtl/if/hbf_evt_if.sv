interface hbf_evt_if;

  import hbf_pkg::*;

  // marked row of a trigger
  logic start;
  row_t start_row;
  logic [PORTS-1:0] start_missing;
  logic [PORTS-1:0] start_realigned;

  // every port lost: the newest event's data ends here
  logic data_end;
  row_t data_end_row;

  // port health
  logic [PORTS-1:0] port_lost;
  logic [PORTS-1:0] admitted;
  logic core_trigger;

  modport ingress(
      output start,
      output start_row,
      output start_missing,
      output start_realigned,
      output data_end,
      output data_end_row,
      output port_lost,
      output admitted,
      output core_trigger
  );

  modport ctl(
      input start,
      input start_row,
      input start_missing,
      input start_realigned,
      input data_end,
      input data_end_row,
      input port_lost,
      input admitted,
      input core_trigger
  );

endinterface
