# Layout flow commands
#
# syn/pnr/run_pnr.py takes the synthesis and equivalence steps from these
# hooks, the router from PNR_OPENROAD_EXE and the simulator from
# SIM_TEMPLATE and SIM_NETLIST_OPTS in tools.mk.

PNR_SYNTH_HOOK    := tools/pnr_synth.sh
PNR_EQUIV_HOOK    := tools/pnr_equiv.sh

export PNR_OPENROAD_EXE PNR_SYNTH_HOOK PNR_EQUIV_HOOK SIM_TEMPLATE SIM_NETLIST_OPTS
