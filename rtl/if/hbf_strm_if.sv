interface hbf_strm_if;

  import hbf_pkg::*;

  logic valid;
  logic ready;
  strm_t data;

  modport source(output valid, input ready, output data);

  modport sink(input valid, output ready, input data);

endinterface
