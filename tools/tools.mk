# Tool commands for the team's simulator, synthesis, layout and equivalence tools

# Simulator: compile and run in one step, four-state
SIM_RUN ?= poppy sim

# Synthesis lint: latches, loops, undriven and multiply driven nets
ELAB_CMD ?= gatesyn --no-guess --allow GUESS lint --top rdc_top --rules chip --no-latches --portable

# Synthesis
SYN_CMD ?= gatesyn

# Equivalence
EQ_CMD ?= eqcheck

# Place and route, used as OPENROAD_EXE by the layout flow
PNR_EXE ?= /usr/local/bin/laypnr

export SIM_RUN
