# Slow-corner synthesis of one block of a build

# Take the build, top and output folder
if {[llength $argv] != 3} {
  error "usage: gatesyn tools/synth.tcl large|small|large_pnr TOP OUT_DIR"
}
lassign $argv build top out_dir
file mkdir $out_dir
set stem $out_dir/${top}_$build

# Expand the simulator file list into sources, include folders and defines
proc read_words {path} {
  set channel [open $path]
  set text [regsub -all -line {//.*$} [read $channel] {}]
  close $channel
  return [regexp -all -inline {\S+} $text]
}

proc read_list {path} {
  set words [read_words $path]
  set options {}
  set sources {}
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      lassign [read_list [lindex $words [incr index]]] more_options more_sources
      lappend options {*}$more_options
      lappend sources {*}$more_sources
    } elseif {[regexp {^\+incdir\+(.+)$} $word -> folder]} {
      lappend options -include $folder
    } elseif {[regexp {^\+define\+(\w+)$} $word -> name]} {
      lappend options -define $name=1
    } elseif {[string match {[-+]*} $word]} {
      error "$path: option '$word' is not understood"
    } else {
      lappend sources $word
    }
  }
  return [list $options $sources]
}

# Read the slow-corner cells first and the macros last
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib {
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
} {
  read_liberty $lib_dir/$lib
}
foreach model [read_words rtl/ram/models.f] {
  read_liberty $lib_dir/[file rootname [file tail $model]].lib
}

# Read the design
lassign [read_list rtl/gx_$build.f] options sources
read_rtl -top $top -ignore_assertions {*}$options {*}$sources
set_design_rules -same_polarity -no_loops
set_reset_inputs rst_n
set_thread_count 4
read_sdc syn/gx_xpf.sdc

# Build the netlist and report its cells, slack and layout estimate
synthesize -effort high
report_results > $stem.results.rpt
report_estimate -path_count 4 > $stem.estimate.rpt
report_cell_usage > $stem.cells.rpt
write_netlist $stem.v
