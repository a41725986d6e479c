module hbf_tb_adc
  import hbf_pkg::*;
(
    output logic adc_clk,
    output logic [PORTS-1:0] afe_clk,
    output logic tx_trigger
);

  realtime period_ns;
  realtime skew_ns[PORTS];

  // one-off delay of the next rising edge, which moves the phase of every
  // frame clock against the core clock
  realtime phase_step_ns;
  bit running;
  bit port_running[PORTS];

  // rising ADC edges since time zero, and the last one each port delivered
  longint edge_count;
  longint port_edge[PORTS];

  // time at which tx_trigger last rose
  realtime rise_time;

  // high time of the last sample clock cycle, as the simulator's time
  // precision rounds it
  realtime edge_time;
  realtime high_ns;

  // sample clock
  initial begin
    period_ns = 25.0;
    phase_step_ns = 0.0;
    running = 1'b1;
    edge_count = 0;
    edge_time = 0.0;
    high_ns = 12.5;
    adc_clk = 1'b0;
    tx_trigger = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      skew_ns[p] = 0.0;
      port_running[p] = 1'b1;
    end

    forever begin
      if (!running) wait (running);
      #(period_ns / 2.0 + phase_step_ns);
      phase_step_ns = 0.0;
      edge_count++;
      adc_clk = 1'b1;
      edge_time = $realtime;
      #(period_ns / 2.0);
      adc_clk = 1'b0;
      high_ns = $realtime - edge_time;
    end
  end

  // frame clocks, each a fixed skew behind the sample clock
  for (genvar p = 0; p < PORTS; p++) begin : g_frame
    initial afe_clk[p] = 1'b0;

    always @(posedge adc_clk) begin
      if (port_running[p]) begin
        if (skew_ns[p] > 0.0) #(skew_ns[p]);
        port_edge[p] = edge_count;
        afe_clk[p]   = 1'b1;
      end
    end

    always @(negedge adc_clk) begin
      if (skew_ns[p] > 0.0) #(skew_ns[p]);
      afe_clk[p] = 1'b0;
    end
  end

  // set the sample rate in kHz; takes effect at the next edge
  function automatic void set_rate(int unsigned rate_khz);
    period_ns = 1.0e6 / real'(rate_khz);
  endfunction

  // fixed skew of one frame clock, below a quarter period
  function automatic void set_skew(int port, realtime skew);
    skew_ns[port] = skew;
  endfunction

  function automatic void stop_all();
    running = 1'b0;
  endfunction

  function automatic void start_all();
    running = 1'b1;
  endfunction

  function automatic void stop_port(int port);
    port_running[port] = 1'b0;
  endfunction

  function automatic void start_port(int port);
    port_running[port] = 1'b1;
  endfunction

  // The mark edge is recorded half a period before the trigger rises, so
  // that no port has fetched the word of that edge yet.
  task automatic fire_trigger(input int hold_samples, output longint mark_edge);
    @(posedge adc_clk);
    mark_edge = edge_count + 1;
    hbf_tb_pkg::trigger_mark.push_back(mark_edge);
    @(negedge adc_clk);
    tx_trigger = 1'b1;
    rise_time  = $realtime;
    begin
      realtime first_edge = rise_time + period_ns / 2.0 + phase_step_ns + 1.0e9;
      for (int p = 0; p < PORTS; p++)
        if (port_running[p] && rise_time + period_ns / 2.0 + skew_ns[p] < first_edge)
          first_edge = rise_time + period_ns / 2.0 + skew_ns[p];
      hbf_tb_pkg::note_rise(rise_time, first_edge);
    end
    repeat (hold_samples) @(negedge adc_clk);
    tx_trigger = 1'b0;
  endtask

endmodule
