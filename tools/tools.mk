# Tool names for the make flow

SIMULATOR_NAME := poppy
SYNTHESIS_NAME := gatesyn
ROUTER_NAME := laypnr
EQUIVALENCE_NAME := eqcheck

SIMULATE := tools/sim.sh
VERILATE := tools/verilate.sh
ELABORATE := tools/elab.sh
SYNTHESIZE := tools/synth.sh
PLACE_AND_ROUTE := tools/pnr.sh
SYNTHESIZE_UNITS := tools/synth_units.py
EQUIVALENCE_UNITS := tools/equiv_units.py
NETLIST_SIMULATE := tools/netlist_sim.py
