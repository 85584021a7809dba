# Clock pins of the memory macros
proc gx_macro_clock_pins {} {
  set pins {}
  foreach pin [get_pins -of_objects [get_cells -hierarchical -filter "ref_name =~ fake*"]] {
    if {[get_property $pin direction] eq "input" && [get_property $pin is_clock]} {
      lappend pins $pin
    }
  }
  return $pins
}
