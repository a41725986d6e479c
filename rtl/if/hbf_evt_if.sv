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

  // timeout once a port's rows are in, and the newest event's reach, from hbf_ctl
  logic [7:0] rejoin_cycles;
  reach_t reach_rows;

  modport ingress(
      output start,
      output start_row,
      output start_missing,
      output start_realigned,
      output data_end,
      output data_end_row,
      output port_lost,
      output admitted,
      output core_trigger,
      input rejoin_cycles,
      input reach_rows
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
      input core_trigger,
      output rejoin_cycles,
      output reach_rows
  );

endinterface
