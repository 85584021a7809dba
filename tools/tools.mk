# Flow tool commands
#
# Only this folder names the simulator, synthesis, layout and equivalence
# tools. The Makefile and the scripts use the variables below.

# Simulation: {files}, {top}, {seed} and {args} are filled in per test
SIM_TEMPLATE      := poppy sim {files} --top {top} --seed {seed} {args}
SIM_RANDOM_STATE  := --two-state=random:{seed} --two-state-module {dut}
SIM_NETLIST_OPTS  := -nospecify

# Error lines of a simulation (errors, failed assertions, fatals, run-time errors) and the exit
# code that an error gives, for the regression runner's known-failure rule
SIM_ERROR_LINE    := ^(ERROR|FATAL):|^[^ :]+:[0-9]+: error:
SIM_ERROR_EXIT    := 1
export SIM_ERROR_LINE SIM_ERROR_EXIT

# Elaboration check: latches, loops, undriven and multiply driven nets
ELAB_CMD          := gatesyn lint --rules chip --no-latches
ELAB_OURS_OPT     := --ours
ELAB_TOP_OPT      := --top

# Synthesis
SYNTH_CMD         := gatesyn tools/synth.tcl

# Layout, run under the stock flow
PNR_OPENROAD_EXE  := /usr/local/bin/laypnr

# Equivalence
EQUIV_CMD         := eqcheck --config
