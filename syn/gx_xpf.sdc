# Timing constraints, 480 MHz on ASAP7 (times in ps)

# Create the clock
set gx_clock_period 2083
create_clock -name clk -period $gx_clock_period [get_ports clk]
set_clock_uncertainty 60 [get_clocks clk]

# Split the ports into data and control
set gx_data_inputs {}
foreach gx_port [all_inputs] {
  if {[get_name $gx_port] ni {clk rst_n}} {
    lappend gx_data_inputs $gx_port
  }
}
set gx_data_outputs [all_outputs]

# Give a fifth of the period to the logic outside the block, and at least 50 ps
set_input_delay -max 420 -clock clk $gx_data_inputs
set_input_delay -min 50 -clock clk $gx_data_inputs
set_output_delay -max 420 -clock clk $gx_data_outputs
set_output_delay -min 50 -clock clk $gx_data_outputs

# The reset input stays untimed until placement has buffered it, because
# until then its single net drives every reset pin and its slack means
# nothing. The layout sets gx_reset_buffered and reads this file again
# after placement, which gives it the same delays as a data input.
if {[info exists gx_reset_buffered] && $gx_reset_buffered} {
  set_input_delay -max 420 -clock clk [get_ports rst_n]
  set_input_delay -min 50 -clock clk [get_ports rst_n]
}
