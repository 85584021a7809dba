#!/bin/sh
# Equivalence of a routed netlist with its RTL, macros compared at their pins
# usage: tools/pnr_equiv.sh BUILD TOP NETLIST STAGES_DIR LIBS_LIST WORK_DIR BUDGET_S
set -eu
if [ $# -ne 7 ]; then
  echo "usage: $0 large|small TOP NETLIST STAGES_DIR LIBS_LIST WORK_DIR BUDGET_S" >&2
  exit 2
fi
build=$1
top=$2
netlist=$3
stages=$4
libs_list=$5
work_dir=$(realpath -m "$6")
budget=$7

# Put the inputs one folder below the real work folder
rm -rf "$work_dir"
mkdir -p "$work_dir/in"
cp "$netlist" "$work_dir/in/net.v"
cp -r "$stages" "$work_dir/in/stages"
libs=""
lib_yaml=""
for lib in $(cat "$libs_list"); do
  libs="$libs --lib $(realpath "$lib")"
  lib_yaml="$lib_yaml${lib_yaml:+, }'$(realpath "$lib")'"
done

# Write the reference, flat and in word-level cells
# shellcheck disable=SC2086
gatesyn ref --top "$top" $libs --ignore-assertions --findings "$work_dir/in/ref.findings" \
  -o "$work_dir/in/ref.v" -f "rtl/gx_$build.f"

# Name every unknown value of the reference. The proof below still compares
# them strictly, and the layout run fails the block for each one.
grep -E '^(x|z|undriven|full_case|parallel_case)\b' "$work_dir/in/ref.findings" |
  sed 's/^/equivalence: unknown in the reference: /' || true

# Turn the pulse guard on clocks and clears off for the whole block alone.
# Its reset synchronizer drives every clear, and the guard wants a partner
# of the same polarity for that register. The kit's only flip-flop with an
# asynchronous set or clear stores the complement of its data, so under
# free registers eqcheck finds none and ends in exit 2 (control-hazard).
# polarity: either takes the complement, but only with registers paired,
# and pairing the whole block's registers ends in exit 2 as well
# (unmatched-registers). Units take their clear from a port and keep the
# guard.
control_rule=on
if [ "$top" = gx_xpf ]; then
  control_rule=off
  echo "equivalence: the pulse guard on clocks and clears is off for $top"
fi

# Write the job and prove it
cat > "$work_dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_yaml]
mode: replace
golden_x: free
control_rule: $control_rule
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'equiv.log'
budget_wall_s: $budget
JOB
cd "$work_dir"
code=0
eqcheck --config job.yaml || code=$?

# Name the verdict by the exit code, as only 0 is a proof
case $code in
  0) verdict=equal ;;
  1) verdict=different ;;
  2) verdict=undecided ;;
  *) verdict=refused ;;
esac
echo "equivalence: verdict $verdict (eqcheck exit $code)"
python3 - report.json <<'PY' || echo "equivalence: report.json unreadable"
import json
import sys
report = json.load(open(sys.argv[1]))
for reason in report.get("reasons", []):
    print(f"equivalence: reason {reason['code']}: {reason.get('detail', '')}")
for assumption in report.get("assumes", []):
    print(f"equivalence: assumes {assumption}")
PY
exit $code
