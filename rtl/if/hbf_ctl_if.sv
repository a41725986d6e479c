interface hbf_ctl_if;

  import hbf_pkg::*;

  // configuration
  global_cfg_t glb;
  logic [CHANNELS-1:0] chan_mask;
  logic [7:0] loss_cycles;

  // event contexts, fixed from allocation to release
  logic [CONTEXTS-1:0] ctx_allocated;
  event_cfg_t ctx_cfg[CONTEXTS];
  ctx_run_t ctx_run[CONTEXTS];

  // table write broadcast
  logic tbl_valid;
  table_e tbl_id;
  logic [TBL_INDEX_W-1:0] tbl_index;
  logic [31:0] tbl_data;

  // preparation of the next context by hbf_geom
  logic prep_valid;
  ctx_t prep_ctx;
  logic prep_start;
  logic prep_done;

  // engine progress: context each engine works on or waits for
  ctx_t eng_ctx[ENGINES];
  logic [ENGINES-1:0] eng_busy;

  // context finished by hbf_out
  logic release_valid;
  ctx_t release_ctx;

  // status causes, one pulse each
  logic [CHANNELS-1:0] pattern_error;
  logic out_read_error;
  logic out_write_error;
  logic out_frame_dropped;
  logic out_desc_written;
  logic [5:0] out_desc_write_index;

  modport ctl(
      output glb,
      output chan_mask,
      output loss_cycles,
      output ctx_allocated,
      output ctx_cfg,
      output ctx_run,
      output tbl_valid,
      output tbl_id,
      output tbl_index,
      output tbl_data,
      output prep_valid,
      output prep_ctx,
      input prep_start,
      input prep_done,
      input eng_ctx,
      input eng_busy,
      input release_valid,
      input release_ctx,
      input pattern_error,
      input out_read_error,
      input out_write_error,
      input out_frame_dropped,
      input out_desc_written,
      input out_desc_write_index
  );

  modport ingress(
      input glb,
      input chan_mask,
      input loss_cycles,
      input tbl_valid,
      input tbl_id,
      input tbl_index,
      input tbl_data,
      output pattern_error
  );

  modport geom(
      input glb,
      input ctx_allocated,
      input ctx_cfg,
      input ctx_run,
      input tbl_valid,
      input tbl_id,
      input tbl_index,
      input tbl_data,
      input prep_valid,
      input prep_ctx,
      output prep_start,
      output prep_done,
      input eng_ctx,
      input eng_busy
  );

  modport engine(
      input ctx_allocated,
      input ctx_cfg,
      input ctx_run,
      input tbl_valid,
      input tbl_id,
      input tbl_index,
      input tbl_data
  );

  modport sum(input ctx_allocated, input ctx_cfg, input ctx_run);

  modport iq(
      input ctx_cfg,
      input ctx_run,
      input tbl_valid,
      input tbl_id,
      input tbl_index,
      input tbl_data
  );

  modport out(
      input glb,
      input ctx_cfg,
      input ctx_run,
      output release_valid,
      output release_ctx,
      output out_read_error,
      output out_write_error,
      output out_frame_dropped,
      output out_desc_written,
      output out_desc_write_index
  );

endinterface
