#!/bin/sh
# Synthesis for layout, with the stages that guide the equivalence check
# usage: tools/pnr_synth.sh BUILD TOP OUT_DIR SDC
set -eu
if [ $# -ne 4 ]; then
  echo "usage: $0 large|small TOP OUT_DIR SDC" >&2
  exit 2
fi
build=$1
top=$2
out_dir=$3
sdc=$4
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
mkdir -p "$out_dir"

# List the slow-corner cells, then the macros last
libs=""
for lib in \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib; do
  libs="$libs --lib $lib_dir/$lib"
done
for model in $(cat rtl/ram/models.f); do
  libs="$libs --lib $lib_dir/$(basename "$model" .v).lib"
done
echo "$libs" | tr ' ' '\n' | grep -v '^--lib$' | grep . > "$out_dir/libs.txt"

# Build the netlist. Registers keep the polarity of the source so that
# the equivalence check can pair them.
# shellcheck disable=SC2086
gatesyn --threads "${PNR_SYNTH_THREADS:-2}" --top "$top" $libs --sdc "$sdc" \
  --reset rst_n --same-polarity --no-loops --ignore-assertions \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --stages "$out_dir/stages" --stat "$out_dir/$top.stat" \
  -o "$out_dir/$top.v" -f "rtl/gx_$build.f"
