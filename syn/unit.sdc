# a unit synthesized alone sees only the core clock
set clk_period 3000

create_clock -name core_clk -period $clk_period [get_ports clk]

set_input_delay -clock core_clk -max 600 [all_inputs -no_clocks]
set_input_delay -clock core_clk -min 50 [all_inputs -no_clocks]
set_output_delay -clock core_clk -max 600 [all_outputs]
set_output_delay -clock core_clk -min 50 [all_outputs]
