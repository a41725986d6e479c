interface hbf_out_job_if;

  import hbf_pkg::*;
  import hbf_out_pkg::*;

  // jobs in stream order
  logic valid;
  logic ready;
  job_t job;

  // gather buffer read by the slot fill
  logic gather_read;
  logic [GATHER_ADDR_W-1:0] gather_addr;
  logic [BLOCK_BITS-1:0] gather_data;

  // gather block handed over
  logic free_valid;
  line_t free_line;
  logic free_half;

  // descriptor write response
  logic desc_done;

  modport intake(
      output valid,
      input ready,
      output job,
      input gather_read,
      input gather_addr,
      output gather_data,
      input free_valid,
      input free_line,
      input free_half,
      input desc_done
  );

  modport xfer(
      input valid,
      output ready,
      input job,
      output gather_read,
      output gather_addr,
      input gather_data,
      output free_valid,
      output free_line,
      output free_half,
      output desc_done
  );

endinterface
