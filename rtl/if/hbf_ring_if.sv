interface hbf_ring_if #(
    parameter int unsigned N = hbf_pkg::ENGINES
);

  import hbf_pkg::*;

  // request: one 8-sample window per enabled lane, starting at row index I-3
  logic [N-1:0] req_valid;
  logic [N-1:0][LANES-1:0] req_enable;
  row_t [N-1:0][LANES-1:0] req_row;
  logic [N-1:0] req_limit_valid;
  row_t [N-1:0] req_limit;

  // response, RING_RSP_LAT cycles after the request
  logic [N-1:0][LANES-1:0] rsp_valid;
  sample_t [N-1:0][LANES-1:0][TAPS-1:0] rsp_data;
  ring_status_e [N-1:0][LANES-1:0] rsp_status;

  // rows below this index have been written
  row_t committed_row;

  modport requester(
      output req_valid,
      output req_enable,
      output req_row,
      output req_limit_valid,
      output req_limit,
      input rsp_valid,
      input rsp_data,
      input rsp_status,
      input committed_row
  );

  modport responder(
      input req_valid,
      input req_enable,
      input req_row,
      input req_limit_valid,
      input req_limit,
      output rsp_valid,
      output rsp_data,
      output rsp_status,
      output committed_row
  );

endinterface
