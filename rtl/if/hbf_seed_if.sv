interface hbf_seed_if;

  import hbf_pkg::*;
  import hbf_geom_pkg::*;

  // one seed row: the 16 lanes of one engine, buffer, slot and group
  logic wr_valid;
  logic [ENGINE_W-1:0] wr_engine;
  logic wr_buf;
  logic [SLOT_W-1:0] wr_slot;
  logic [GROUP_W-1:0] wr_group;
  rx_seed_t [LANES-1:0] wr_seed;

  // line setup of a slot, written before its first block completes
  logic setup_valid;
  logic [ENGINE_W-1:0] setup_engine;
  logic setup_buf;
  logic [SLOT_W-1:0] setup_slot;
  line_setup_t setup;

  // every group of a slot seeded for one block, with its transmit seed
  logic done_valid;
  logic [ENGINE_W-1:0] done_engine;
  logic done_buf;
  logic [SLOT_W-1:0] done_slot;
  logic [BLOCK_W-1:0] done_block;
  tx_seed_t done_tx;

  // block whose seeds each slot of each engine has loaded, in its current buffer
  logic [BLOCK_W-1:0] loaded_block[ENGINES][SLOTS];

  modport geom(
      output wr_valid,
      output wr_engine,
      output wr_buf,
      output wr_slot,
      output wr_group,
      output wr_seed,
      output setup_valid,
      output setup_engine,
      output setup_buf,
      output setup_slot,
      output setup,
      output done_valid,
      output done_engine,
      output done_buf,
      output done_slot,
      output done_block,
      output done_tx,
      input loaded_block
  );

  modport engine(
      input wr_valid,
      input wr_engine,
      input wr_buf,
      input wr_slot,
      input wr_group,
      input wr_seed,
      input setup_valid,
      input setup_engine,
      input setup_buf,
      input setup_slot,
      input setup,
      input done_valid,
      input done_engine,
      input done_buf,
      input done_slot,
      input done_block,
      input done_tx
  );

endinterface
