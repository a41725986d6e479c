interface hbf_sched_if;

  import hbf_pkg::*;

  // engine issue side
  logic [CYCLE_W-1:0] issue_cycle;
  logic issue_frame_start;
  logic [GROUP_W-1:0] issue_k;
  logic issue_read;

  // ring side, the issue side delayed by RING_REQ_LAT
  logic [GROUP_W-1:0] ring_k;
  logic ring_read;
  logic ring_write;

  modport timebase(
      output issue_cycle,
      output issue_frame_start,
      output issue_k,
      output issue_read,
      output ring_k,
      output ring_read,
      output ring_write
  );

  modport engine(input issue_cycle, input issue_frame_start, input issue_k, input issue_read);

  modport ring(input ring_k, input ring_read, input ring_write);

endinterface
