#!/bin/sh
# Synthesis for layout, with the stages that guide the equivalence check
# usage: tools/pnr_synth.sh BUILD TOP OUT_DIR SDC
set -eu
if [ $# -ne 4 ]; then
  echo "usage: $0 large|small|large_pnr TOP OUT_DIR SDC" >&2
  exit 2
fi
build=$1
top=$2
out_dir=$3
sdc=$4
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$out_dir"

# List the slow-corner cells, then the macros last
{
  for lib in \
    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
    asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib; do
    echo "$lib_dir/$lib"
  done
  for model in $(cat rtl/ram/models.f); do
    echo "$lib_dir/$(basename "$model" .v).lib"
  done
} > "$out_dir/libs.txt"

# Build the netlist
echo "synthesis: $top of the $build build into $out_dir"
gatesyn tools/pnr_synth.tcl "$build" "$top" "$out_dir" "$sdc" "$out_dir/libs.txt"
