# Synthesis and slow-corner timing for one build and one top
#   arguments: build (large or small), top module, output folder

lassign $argv build top out_dir
file mkdir $out_dir
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

# Read the slow-corner cells, then the macros
foreach lib {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty $lib_dir/$lib
}
set sources {}
set macros {}
set list_file [open rtl/gx_$build.f]
foreach word [split [read $list_file]] {
  if {$word eq "" || [string match "+*" $word] || [string match "#*" $word]} continue
  lappend sources $word
}
close $list_file
set model_file [open rtl/ram/models.f]
foreach word [split [read $model_file]] {
  if {$word eq "" || [string match "#*" $word]} continue
  lappend macros [file rootname [file tail $word]]
}
close $model_file
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

# Read the design
set define GX_BUILD_[string toupper $build]
read_rtl -top $top -include rtl/include -define $define=1 {*}$sources
read_sdc syn/gx_xpf.sdc

# Build and report
synthesize -effort high
report_results
report_design_area
report_memories
report_cell_usage
report_wns -max
report_tns -max
report_checks -path_count 40 -group_path_count 5 -format end
report_checks -path_count 5
write_netlist $out_dir/${top}_$build.v
