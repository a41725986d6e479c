// The equivalence check needs flat ports at the top, so the interfaces of
// hbf_geom are instantiated here and every modport signal is brought out.
module hbf_geom_equiv
  import hbf_pkg::*;
  import hbf_geom_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  global_cfg_t                   glb,
    input  logic        [   CONTEXTS-1:0] ctx_allocated,
    input  event_cfg_t  [   CONTEXTS-1:0] ctx_cfg,
    input  ctx_run_t    [   CONTEXTS-1:0] ctx_run,
    input  logic                          tbl_valid,
    input  table_e                        tbl_id,
    input  logic        [TBL_INDEX_W-1:0] tbl_index,
    input  logic        [           31:0] tbl_data,
    input  logic                          prep_valid,
    input  ctx_t                          prep_ctx,
    output logic                          prep_start,
    output logic                          prep_done,
    input  ctx_t        [    ENGINES-1:0] eng_ctx,
    input  logic        [    ENGINES-1:0] eng_busy,

    output logic                                         wr_valid,
    output logic        [ENGINE_W-1:0]                   wr_engine,
    output logic                                         wr_buf,
    output logic        [  SLOT_W-1:0]                   wr_slot,
    output logic        [ GROUP_W-1:0]                   wr_group,
    output rx_seed_t    [   LANES-1:0]                   wr_seed,
    output logic                                         setup_valid,
    output logic        [ENGINE_W-1:0]                   setup_engine,
    output logic                                         setup_buf,
    output logic        [  SLOT_W-1:0]                   setup_slot,
    output line_setup_t                                  setup,
    output logic                                         done_valid,
    output logic        [ENGINE_W-1:0]                   done_engine,
    output logic                                         done_buf,
    output logic        [  SLOT_W-1:0]                   done_slot,
    output logic        [ BLOCK_W-1:0]                   done_block,
    output tx_seed_t                                     done_tx,
    input  logic        [ ENGINES-1:0][SLOTS-1:0][BLOCK_W-1:0] loaded_block
);

  hbf_ctl_if ctl ();
  hbf_seed_if seed ();

  assign ctl.glb = glb;
  assign ctl.ctx_allocated = ctx_allocated;
  assign ctl.tbl_valid = tbl_valid;
  assign ctl.tbl_id = tbl_id;
  assign ctl.tbl_index = tbl_index;
  assign ctl.tbl_data = tbl_data;
  assign ctl.prep_valid = prep_valid;
  assign ctl.prep_ctx = prep_ctx;
  assign ctl.eng_busy = eng_busy;
  assign prep_start = ctl.prep_start;
  assign prep_done = ctl.prep_done;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_context
    assign ctl.ctx_cfg[c] = ctx_cfg[c];
    assign ctl.ctx_run[c] = ctx_run[c];
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    assign ctl.eng_ctx[e] = eng_ctx[e];
    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      assign seed.loaded_block[e][s] = loaded_block[e][s];
    end
  end

  assign wr_valid = seed.wr_valid;
  assign wr_engine = seed.wr_engine;
  assign wr_buf = seed.wr_buf;
  assign wr_slot = seed.wr_slot;
  assign wr_group = seed.wr_group;
  assign wr_seed = seed.wr_seed;
  assign setup_valid = seed.setup_valid;
  assign setup_engine = seed.setup_engine;
  assign setup_buf = seed.setup_buf;
  assign setup_slot = seed.setup_slot;
  assign setup = seed.setup;
  assign done_valid = seed.done_valid;
  assign done_engine = seed.done_engine;
  assign done_buf = seed.done_buf;
  assign done_slot = seed.done_slot;
  assign done_block = seed.done_block;
  assign done_tx = seed.done_tx;

  hbf_geom u_geom (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl.geom),
      .seed (seed.geom)
  );

endmodule
