# Synthesis for layout

# Take the build, top, output folder, constraints and library list
if {[llength $argv] != 5} {
  error "usage: gatesyn tools/pnr_synth.tcl large|small|large_pnr TOP OUT_DIR SDC LIBS_LIST"
}
lassign $argv build top out_dir sdc libs_list
source [file join [file dirname [info script]] file_list.tcl]
file mkdir $out_dir

# Read the cells, then the macros, as the list gives them
set channel [open $libs_list]
foreach lib [split [string trim [read $channel]] "\n"] {
  read_liberty $lib
}
close $channel
set_dont_use -quiet {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Keep every register that is read, constant and twin ones too, with the
# value of the source. The equivalence check then pairs them one to one,
# which its pulse guard needs for the reset synchronizer.
set_keep_registers
lassign [read_list rtl/gx_$build.f] options sources
read_rtl -top $top -ignore_assertions {*}$options {*}$sources
set_design_rules -same_polarity -no_loops
set_reset_inputs rst_n
set_thread_count [expr {[info exists ::env(PNR_SYNTH_THREADS)] ? $::env(PNR_SYNTH_THREADS) : 2}]
read_sdc $sdc

# Build the netlist with the stages that guide the equivalence check
synthesize -stages $out_dir/stages
report_cell_usage > $out_dir/$top.stat
write_netlist $out_dir/$top.v
