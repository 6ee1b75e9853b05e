# Commands of the simulator, synthesis, the router and the equivalence checker.
# The Makefile calls only these variables and the scripts beside this file.
TOOLS_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

SIM_RUN := $(TOOLS_DIR)sim.sh
ELAB_RUN := $(TOOLS_DIR)elab.sh
SYNTH_RUN := $(TOOLS_DIR)synth.sh
EQ_RUN := $(TOOLS_DIR)eqcheck.sh
GL_RUN := $(TOOLS_DIR)gl_sim.sh
PNR_RUN := $(TOOLS_DIR)pnr.sh

TOOL_VERSIONS := poppy gatesyn laypnr eqcheck
