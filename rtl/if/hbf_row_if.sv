interface hbf_row_if;

  import hbf_pkg::*;

  // newest 16 rows, row r in slot r mod 16, and the batch of count rows from
  // first_row that the store takes in its write slot
  logic take;
  logic [BANK_W:0] count;
  row_t first_row;
  sample_t [BLOCK_ROWS-1:0][CHANNELS-1:0] data;

  modport ingress(input take, output count, output first_row, output data);

  modport store(output take, input count, input first_row, input data);

endinterface
