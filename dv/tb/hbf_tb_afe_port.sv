module hbf_tb_afe_port
  import hbf_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic afe_clk,
    input longint adc_edge,
    output logic afe_rst_n,
    output logic [LANES-1:0][SAMPLE_W-1:0] afe_data
);

  initial begin
    afe_rst_n = 1'b0;
    afe_data  = '0;
    wait (hbf_tb_pkg::afe_release);
    @(negedge afe_clk);
    afe_rst_n <= 1'b1;

    forever begin
      wait (hbf_tb_pkg::port_reset_request[PORT] > 0);
      reset(hbf_tb_pkg::port_reset_request[PORT], 200.0);
      hbf_tb_pkg::port_reset_request[PORT] = 0;
    end
  end

  // The port captures on its rising edge the sample of the next ADC edge, so
  // the word is changed on the falling edge, half a period from either capture.
  always @(negedge afe_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      afe_data[lane] <= hbf_tb_pkg::afe_word(PORT * LANES + lane, adc_edge + 1);
    end
  end

  // reset synchronous to the frame clock, or immediate when it is stopped
  task automatic reset(input int frame_cycles, input realtime timeout_ns);
    fork
      begin
        @(negedge afe_clk);
      end
      begin
        #(timeout_ns);
      end
    join_any
    disable fork;
    afe_rst_n <= 1'b0;
    repeat (frame_cycles) begin
      fork
        begin
          @(negedge afe_clk);
        end
        begin
          #(timeout_ns);
        end
      join_any
      disable fork;
    end
    afe_rst_n <= 1'b1;
  endtask

endmodule
