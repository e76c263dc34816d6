# Team tool commands, included by the top Makefile

# Simulator: compile and run one testbench
SIM_RUN = poppy sim
# A synthesized netlist runs on the kit's cell models without their specify blocks
SIM_NETLIST_OPTIONS = -nospecify

# Synthesis tool: elaboration lint and synthesis
ELAB_LINT = gatesyn lint --rules chip --no-latches
SYNTH = gatesyn

# Equivalence checker and router, used by the sign-off targets
EQCHECK = eqcheck
ROUTER_EXE = /usr/local/bin/laypnr
