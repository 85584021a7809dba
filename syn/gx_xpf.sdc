# Timing constraints, 480 MHz on ASAP7 (times in ps, loads in fF)

# Create the clock
set gx_clock_period 2083
create_clock -name clk -period $gx_clock_period [get_ports clk]

# Clock tree insertion delay at the slow corner, the mean over four layouts
# of the small build's gx_res alone of the median arrival at its registers
set gx_clock_insertion 148

# Give the clock its insertion delay as ideal latency. The flow propagates
# the clock after the clock tree, which replaces this value with the tree's
# own delay, so before the tree the ports see the same budget as after it.
set_clock_latency $gx_clock_insertion [get_clocks clk]

# Create the clock of the logic outside, whose registers sit at the same
# depth of the clock tree. Its latency is source latency, because the flow
# drops a virtual clock's network latency when it propagates every clock.
create_clock -name clk_outside -period $gx_clock_period
set_clock_latency -source $gx_clock_insertion [get_clocks clk_outside]
set gx_clock_uncertainty 60
set_clock_uncertainty $gx_clock_uncertainty [get_clocks {clk clk_outside}]

# Split the ports into data and control
set gx_data_inputs {}
foreach gx_port [all_inputs] {
  if {[get_name $gx_port] ni {clk rst_n}} {
    lappend gx_data_inputs $gx_port
  }
}
set gx_data_outputs [all_outputs]

# Give a fifth of the period to the logic outside the block, and at least 50 ps
set_input_delay -max 420 -clock clk_outside $gx_data_inputs
set_input_delay -min 50 -clock clk_outside $gx_data_inputs
set_output_delay -max 420 -clock clk_outside $gx_data_outputs
set_output_delay -min 50 -clock clk_outside $gx_data_outputs

# Drive the inputs from an ordinary buffer, and load each output with about
# four buffer inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $gx_data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports rst_n]
set_load 2.0 $gx_data_outputs

# The reset input stays untimed until placement has buffered it, because
# until then its single net drives every reset pin and its slack means
# nothing. The layout sets gx_reset_buffered and reads this file again
# after placement, which gives it the same delays as a data input.
if {[info exists gx_reset_buffered] && $gx_reset_buffered} {
  set_input_delay -max 420 -clock clk_outside [get_ports rst_n]
  set_input_delay -min 50 -clock clk_outside [get_ports rst_n]
}
