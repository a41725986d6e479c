interface hbf_dly_if;

  import hbf_pkg::*;
  import hbf_geom_pkg::*;

  // one command per read cycle: the line-sample and group the lanes work on
  logic cmd_valid;
  ctx_t cmd_ctx;
  logic [SLOT_W-1:0] cmd_slot;
  logic [GROUP_W-1:0] cmd_group;
  depth_t cmd_depth;

  // the engine is done with a context: its buffer's seeds and setup are stale
  logic release_valid;
  logic release_buf;

  // lane delays, DLY_LAT cycles after the command
  logic out_valid;
  logic signed [LANES-1:0][DELAY_W-1:0] out_index;
  // fraction: 4-bit interpolator phase above a 3-bit sub-phase
  logic [LANES-1:0][FRAC_W-1:0] out_frac;
  logic [LANES-1:0] out_dir_ok;

  // seeds and setup present per buffer and slot, for the start conditions
  logic seed_valid[2][SLOTS];
  logic [BLOCK_W-1:0] seed_block[2][SLOTS];
  logic setup_valid[2][SLOTS];
  line_setup_t setup[2][SLOTS];

  modport engine(
      output cmd_valid,
      output cmd_ctx,
      output cmd_slot,
      output cmd_group,
      output cmd_depth,
      output release_valid,
      output release_buf,
      input out_valid,
      input out_index,
      input out_frac,
      input out_dir_ok,
      input seed_valid,
      input seed_block,
      input setup_valid,
      input setup
  );

  modport dly(
      input cmd_valid,
      input cmd_ctx,
      input cmd_slot,
      input cmd_group,
      input cmd_depth,
      input release_valid,
      input release_buf,
      output out_valid,
      output out_index,
      output out_frac,
      output out_dir_ok,
      output seed_valid,
      output seed_block,
      output setup_valid,
      output setup
  );

endinterface
