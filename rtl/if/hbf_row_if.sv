interface hbf_row_if;

  import hbf_pkg::*;

  // batch of new rows, committed in the store's write cycle
  logic take;
  logic [BANK_W:0] count;
  row_t first_row;
  sample_t [BANKS-1:0][CHANNELS-1:0] data;

  modport ingress(input take, output count, output first_row, output data);

  modport store(output take, input count, input first_row, input data);

endinterface
