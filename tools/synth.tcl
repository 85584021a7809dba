# Slow-corner synthesis and timing

# Take the build, top and output folder, and the settings of trial runs
if {[llength $argv] != 3} {
  error "usage: gatesyn tools/synth.tcl large|small TOP OUT_DIR\
      (environment: GX_SYNTH_EFFORT, GX_SYNTH_THREADS, GX_SYNTH_BLACKBOX for trial runs)"
}
lassign $argv build top out_dir
if {$build ni {large small}} {
  error "unknown build '$build', expected large or small"
}
set effort high
if {[info exists ::env(GX_SYNTH_EFFORT)]} {
  set effort $::env(GX_SYNTH_EFFORT)
}
set threads 4
if {[info exists ::env(GX_SYNTH_THREADS)]} {
  set threads $::env(GX_SYNTH_THREADS)
}
set black_boxes {}
if {[info exists ::env(GX_SYNTH_BLACKBOX)]} {
  set black_boxes $::env(GX_SYNTH_BLACKBOX)
}
file mkdir $out_dir
set stem $out_dir/${top}_$build

# Expand a simulator file list into sources, include folders and defines
proc read_file_list {path sources_var includes_var defines_var} {
  upvar 1 $sources_var sources $includes_var includes $defines_var defines
  if {![file readable $path]} {
    error "file list $path cannot be read"
  }
  set channel [open $path]
  set text [read $channel]
  close $channel
  regsub -all -line {(//|#).*$} $text {} text
  set words [regexp -all -inline {\S+} $text]
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      read_file_list [lindex $words $index] sources includes defines
    } elseif {[string match "+incdir+*" $word]} {
      foreach folder [lrange [split $word +] 2 end] {
        if {$folder ne ""} {lappend includes $folder}
      }
    } elseif {[string match "+define+*" $word]} {
      foreach define [lrange [split $word +] 2 end] {
        if {$define eq ""} continue
        if {[string first = $define] < 0} {append define =1}
        lappend defines $define
      }
    } elseif {[string match "-*" $word] || [string match "+*" $word]} {
      error "file list $path: option '$word' is not understood"
    } else {
      lappend sources $word
    }
  }
}

# Take the sources of the build
set sources {}
set includes {}
set defines {}
read_file_list rtl/gx_$build.f sources includes defines
if {"GX_BUILD_[string toupper $build]=1" ni $defines} {
  error "rtl/gx_$build.f does not define GX_BUILD_[string toupper $build]"
}

# Read the slow-corner cells first and the macros last, as black boxes with timing
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib {
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
} {
  read_liberty $lib_dir/$lib
}
set macros {}
set model_list [open rtl/ram/models.f]
foreach word [regexp -all -inline {\S+} [read $model_list]] {
  lappend macros [file rootname [file tail $word]]
}
close $model_list
foreach macro $macros {
  if {![file readable $lib_dir/$macro.lib]} {
    error "no Liberty file for macro $macro in $lib_dir"
  }
  read_liberty $lib_dir/$macro.lib
}

# Read the design. Registers keep the polarity of the source so that
# equivalence checking can pair them.
set read_options [list -top $top -ignore_assertions]
foreach folder $includes {lappend read_options -include $folder}
foreach define $defines {lappend read_options -define $define}
foreach module $black_boxes {
  puts "synth: trial run, $module is a black box"
  lappend read_options -blackbox $module
}
read_rtl {*}$read_options {*}$sources
set_design_rules -same_polarity -no_loops
set_reset_inputs rst_n
set_thread_count $threads
read_sdc syn/gx_xpf.sdc

# Build the netlist
synthesize -effort $effort

# Name the units of the top by their instance prefixes in the flat netlist
set units {}
if {$top eq "gx_xpf"} {
  set units {
    u_gx_rst_sync u_gx_ing u_gx_lex u_gx_sym u_gx_prd u_gx_nfa u_gx_stk u_gx_res u_gx_csr
  }
  foreach module $black_boxes {
    set units [lsearch -all -inline -not -exact $units u_$module]
  }
}

# Report the summary, area, memories, cells and the layout estimate
report_results > $stem.results.rpt
report_design_area > $stem.area.rpt
report_memories > $stem.memories.rpt
report_cell_usage > $stem.cells.rpt
report_estimate -path_count 4 > $stem.estimate.rpt

# Report the worst paths of the whole, then those into and out of each unit
report_wns > $stem.slack.rpt
report_tns >> $stem.slack.rpt
report_worst_slack >> $stem.slack.rpt
report_checks -path_count 20 -format full > $stem.paths.rpt
set timed_cells [concat [all_registers -cells] [get_cells -filter "is_macro == true"]]
set home [dict create]
foreach unit $units {
  set unit_cells($unit) {}
  foreach cell $timed_cells {
    set name [get_full_name $cell]
    if {[string match "$unit.*" $name]} {
      lappend unit_cells($unit) $cell
      dict set home $name [string range $unit 2 end]
    }
  }
  if {[llength $unit_cells($unit)] == 0} {
    error "no register or macro found in unit $unit"
  }
  puts "synth: worst paths into and out of $unit ([llength $unit_cells($unit)] registers and macros)"
  report_checks -to $unit_cells($unit) -path_count 5 -format full >> $stem.paths.rpt
  report_checks -from $unit_cells($unit) -path_count 5 -format full >> $stem.paths.rpt
}

# Give flattened logic to the unit whose registers and macros it feeds. Logic
# that feeds several units counts under the first of them in the list above.
foreach unit $units {
  set unit_pins [get_pins -of_objects $unit_cells($unit) -filter "direction == input"]
  foreach cell [get_fanin -to $unit_pins -only_cells] {
    set name [get_full_name $cell]
    if {![dict exists $home $name]} {
      dict set home $name [string range $unit 2 end]
    }
  }
}

# Count cells, registers, macros and area per unit, with the rest under the top
set register_names [dict create]
foreach cell [all_registers -cells] {
  dict set register_names [get_full_name $cell] 1
}
set totals [dict create]
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set group $top
  if {[dict exists $home $name]} {
    set group [dict get $home $name]
  }
  dict incr totals "$group cells"
  set area [get_property $cell area]
  if {[dict exists $totals "$group area"]} {
    set area [expr {$area + [dict get $totals "$group area"]}]
  }
  dict set totals "$group area" $area
  if {[get_property $cell is_macro]} {
    dict incr totals "$group macros"
  } elseif {[dict exists $register_names $name]} {
    dict incr totals "$group registers"
  }
}
set unit_report [open $stem.units.rpt w]
puts $unit_report "unit cells registers macros area"
foreach group [lsort -unique [lmap key [dict keys $totals] {lindex $key 0}]] {
  set row [list $group]
  foreach field {cells registers macros} {
    lappend row [expr {[dict exists $totals "$group $field"] ? [dict get $totals "$group $field"] : 0}]
  }
  lappend row [format %.3f [dict get $totals "$group area"]]
  puts $unit_report [join $row " "]
}
close $unit_report

# Write the netlist
write_netlist $stem.v
