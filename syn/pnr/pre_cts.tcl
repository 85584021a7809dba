# Constraints for the clock tree and the repairs that follow it

# Read the constraints again with the reset timed, now that placement has
# buffered its net
set gx_reset_buffered 1
source [file join [file dirname [info script]] .. gx_xpf.sdc]

# Give hold at the memory macros 40 ps more margin until global routing is
# done. Detailed routing took up to 40 ps of hold slack at the fast corner
# from paths into the macros' data and address pins that the repair after
# global routing had met with its margin. The margin is dropped again before
# detailed routing, so the layout is signed off against the constraints alone.
source [file join [file dirname [info script]] macro_pins.tcl]
set gx_macro_clocks [gx_macro_clock_pins]
if {[llength $gx_macro_clocks] > 0} {
  set_clock_uncertainty -hold [expr {$gx_clock_uncertainty + 40}] $gx_macro_clocks
}
