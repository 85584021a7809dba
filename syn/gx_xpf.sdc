# Timing constraints, 480 MHz on ASAP7 (times in ps)

set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 60 [get_clocks clk]

# Data ports only: the reset is unbuffered until placement
set data_inputs {}
foreach port [get_ports {s_axis_* s_axil_* m_axis_tready}] {
  if {[get_property $port direction] eq "input"} {
    lappend data_inputs $port
  }
}
set data_outputs [all_outputs]

# Budget a fifth of the period outside the block, at least 50 ps
set_input_delay -max 420 -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs
set_output_delay -max 420 -clock clk $data_outputs
set_output_delay -min 50 -clock clk $data_outputs
