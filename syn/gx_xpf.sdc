# Timing constraints, 480 MHz on ASAP7 (times in ps)

# Create the clock
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 60 [get_clocks clk]

# Constrain the data ports only. The reset input gets no delay before
# placement, as its tree does not exist until then, so it stays untimed here.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set data_outputs [all_outputs]

# Budget a fifth of the period outside the block, at least 50 ps
set_input_delay -max 420 -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs
set_output_delay -max 420 -clock clk $data_outputs
set_output_delay -min 50 -clock clk $data_outputs
