# Vendor tool commands, included by the Makefile

# Simulation of one test: tools/sim_run.sh LOG TEST SEED RANDINIT PARAMS...
SIM_RUN := $(TOOLS_DIR)/sim_run.sh

# Structural lint of the elaborated design
ELAB_CMD = gatesyn lint --top clb_top --rules chip --no-latches -f rtl/clb.f
