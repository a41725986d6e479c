module hbf_cov_seq
  import hbf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic event_start,
    input event_cfg_t event_cfg,
    input logic skipped,
    input logic swap_done,
    input logic [31:0] swap_trigger,
    input logic mid_event,
    input logic port_lost,
    input logic data_end
);

  localparam logic [15:0] RATE_10 = 16'd10000;
  localparam logic [15:0] RATE_40 = 16'd40000;
  localparam int unsigned RATE_STEP = 4000;

  // previous event that ran
  logic last_valid;
  event_cfg_t last_cfg;
  logic [2:0][2:0] mode_after;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_cfg   <= '0;
      mode_after <= '0;
    end else if (event_start) begin
      last_valid <= 1'b1;
      last_cfg   <= event_cfg;
      if (last_valid) begin
        mode_after[last_cfg.tx_mode][event_cfg.tx_mode] <= 1'b1;
      end
    end
  end

  logic rate_changed;
  logic lines_changed;
  logic [16:0] rate_step;
  logic every_mode_change;

  assign rate_changed = last_valid && event_cfg.fs_khz != last_cfg.fs_khz;
  assign lines_changed = last_valid && event_cfg.lines != last_cfg.lines;
  assign rate_step = (event_cfg.fs_khz > last_cfg.fs_khz) ?
      17'(event_cfg.fs_khz) - 17'(last_cfg.fs_khz) : 17'(last_cfg.fs_khz) - 17'(event_cfg.fs_khz);
  assign every_mode_change = mode_after[TX_FOCUSED][TX_PLANE] && mode_after[TX_FOCUSED][TX_DIVERGING] &&
      mode_after[TX_PLANE][TX_FOCUSED] && mode_after[TX_PLANE][TX_DIVERGING] &&
      mode_after[TX_DIVERGING][TX_FOCUSED] && mode_after[TX_DIVERGING][TX_PLANE];

  // transmit modes
  c_tx_focused :
  cover property (@(posedge clk) disable iff (!rst_n) event_start && event_cfg.tx_mode == TX_FOCUSED);
  c_tx_plane :
  cover property (@(posedge clk) disable iff (!rst_n) event_start && event_cfg.tx_mode == TX_PLANE);
  c_tx_diverging :
  cover property (@(posedge clk) disable iff (!rst_n) event_start && event_cfg.tx_mode == TX_DIVERGING);
  c_tx_every_change :
  cover property (@(posedge clk) disable iff (!rst_n) every_mode_change);

  // rate and line count
  c_rate_and_lines_change :
  cover property (@(posedge clk) disable iff (!rst_n) event_start && rate_changed && lines_changed);
  c_rate_step :
  cover property (@(posedge clk) disable iff (!rst_n)
      event_start && rate_changed && rate_step > 17'(RATE_STEP));
  c_rate_10 :
  cover property (@(posedge clk) disable iff (!rst_n) event_start && event_cfg.fs_khz == RATE_10);
  c_rate_40 :
  cover property (@(posedge clk) disable iff (!rst_n) event_start && event_cfg.fs_khz == RATE_40);
  c_one_line :
  cover property (@(posedge clk) disable iff (!rst_n) event_start && event_cfg.lines == 6'd1);
  c_most_lines :
  cover property (@(posedge clk) disable iff (!rst_n) event_start && event_cfg.lines == 6'(MAX_LINES));

  // output format
  c_rf_iq_alternate :
  cover property (@(posedge clk) disable iff (!rst_n)
      event_start && last_valid && event_cfg.out_iq != last_cfg.out_iq);
  c_decim_change :
  cover property (@(posedge clk) disable iff (!rst_n)
      event_start && last_valid && event_cfg.out_iq && last_cfg.out_iq && event_cfg.decim != last_cfg.decim);

  // compound sets, at the last angle
  c_compound_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      event_start && event_cfg.angles == 6'd2 && event_cfg.angle == 5'd1);
  c_compound_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      event_start && event_cfg.angles == 6'd3 && event_cfg.angle == 5'd2);

  // triggers and swaps
  c_skipped_trigger :
  cover property (@(posedge clk) disable iff (!rst_n) skipped);
  c_swap_running :
  cover property (@(posedge clk) disable iff (!rst_n) swap_done && swap_trigger != '0);

  // lost frame clocks
  c_clock_stop_mid_event :
  cover property (@(posedge clk) disable iff (!rst_n) mid_event && port_lost);
  c_all_stop_mid_event :
  cover property (@(posedge clk) disable iff (!rst_n) mid_event && data_end);

endmodule
