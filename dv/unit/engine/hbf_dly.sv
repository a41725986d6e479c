// stands in for the shipped hbf_dly in the engine testbench, so it must never
// be compiled together with rtl/dly
module hbf_dly
  import hbf_pkg::*;
  import hbf_geom_pkg::*;
  import hbf_lane_ref_pkg::*;
#(
    parameter int unsigned ENGINE_INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    hbf_ctl_if.engine ctl,
    hbf_seed_if.engine seed,
    hbf_dly_if.dly dly,
    output logic [BLOCK_W-1:0] loaded_block[SLOTS]
);

  logic [BLOCK_W-2:0] next_block[2][SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < 2; b++) begin
        for (int s = 0; s < SLOTS; s++) begin
          dly.setup_valid[b][s] <= 1'b0;
          dly.setup[b][s] <= '0;
          next_block[b][s] <= '0;
        end
      end
    end else begin
      if (seed.setup_valid && seed.setup_engine == ENGINE_W'(ENGINE_INDEX)) begin
        dly.setup_valid[seed.setup_buf][seed.setup_slot] <= 1'b1;
        dly.setup[seed.setup_buf][seed.setup_slot] <= seed.setup;
      end
      if (dly.cmd_valid && dly.cmd_depth[7:0] == '0
          && dly.cmd_group == GROUP_W'(ENGINE_INDEX + GROUPS - 1)) begin
        next_block[dly.cmd_ctx[0]][dly.cmd_slot] <= (BLOCK_W - 1)'(dly.cmd_depth >> 8) + 1'b1;
      end
      if (dly.release_valid) begin
        for (int s = 0; s < SLOTS; s++) begin
          dly.setup_valid[dly.release_buf][s] <= 1'b0;
          next_block[dly.release_buf][s] <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int s = 0; s < SLOTS; s++) begin
        dly.seed_valid[b][s] = 1'b1;
        dly.seed_block[b][s] = {1'b0, next_block[b][s]};
      end
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_loaded
    assign loaded_block[s] = '0;
  end

  // delays after DLY_LAT cycles
  logic valid_pipe[DLY_LAT];
  logic [DELAY_W-1:0] index_pipe[DLY_LAT][LANES];
  logic [FRAC_W-1:0] frac_pipe[DLY_LAT][LANES];
  logic dir_pipe[DLY_LAT][LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < DLY_LAT; d++) begin
        valid_pipe[d] <= 1'b0;
      end
    end else begin
      valid_pipe[0] <= dly.cmd_valid;
      for (int d = 1; d < DLY_LAT; d++) begin
        valid_pipe[d] <= valid_pipe[d-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    int delay;
    int channel;
    for (int l = 0; l < LANES; l++) begin
      channel = int'(dly.cmd_group) * LANES + l;
      delay   = lane_delay(dly.setup[dly.cmd_ctx[0]][dly.cmd_slot], channel, int'(dly.cmd_depth));
      index_pipe[0][l] <= DELAY_W'(delay >>> 4);
      frac_pipe[0][l] <= {
        PHASE_W'(delay), SUBPHASE_W'(lane_subphase(channel, int'(dly.cmd_depth)))
      };
      dir_pipe[0][l] <= lane_dir_ok(channel, int'(dly.cmd_depth));
    end
    for (int d = 1; d < DLY_LAT; d++) begin
      index_pipe[d] <= index_pipe[d-1];
      frac_pipe[d]  <= frac_pipe[d-1];
      dir_pipe[d]   <= dir_pipe[d-1];
    end
  end

  always_comb begin
    dly.out_valid = valid_pipe[DLY_LAT-1];
    for (int l = 0; l < LANES; l++) begin
      dly.out_index[l]  = index_pipe[DLY_LAT-1][l];
      dly.out_frac[l]   = frac_pipe[DLY_LAT-1][l];
      dly.out_dir_ok[l] = dir_pipe[DLY_LAT-1][l];
    end
  end

endmodule
