# Reset input delays, added once placement has buffered the reset

# Time the synchronized reset like a data input
set_input_delay -max 420 -clock clk [get_ports rst_n]
set_input_delay -min 50 -clock clk [get_ports rst_n]
