# Layout constraints, 480 MHz on ASAP7 (times in ps)

# Create the clock
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 60 [get_clocks clk]

# Constrain the data ports only. The reset input is unbuffered until
# placement, so its delays are added before the clock tree (reset_delays.tcl).
set data_inputs [list]
foreach port [all_inputs] {
  if {[get_name $port] ni {clk rst_n}} {
    lappend data_inputs $port
  }
}
set data_outputs [all_outputs]

# Give a fifth of the period to the logic outside the block
set_input_delay -max 420 -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs
set_output_delay -max 420 -clock clk $data_outputs
set_output_delay -min 50 -clock clk $data_outputs
