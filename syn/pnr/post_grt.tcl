# End of global routing

# Drop the extra hold margin at the memory macros before detailed routing
source [file join [file dirname [info script]] macro_pins.tcl]
set gx_macro_clocks [gx_macro_clock_pins]
if {[llength $gx_macro_clocks] > 0} {
  unset_clock_uncertainty -hold $gx_macro_clocks
}
