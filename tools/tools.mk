# Vendor tool commands, included by the Makefile

# Simulation of one test: tools/sim_run.sh LOG TEST SEED RANDINIT PARAMS...
SIM_RUN := $(TOOLS_DIR)/sim_run.sh

# Simulation of one MMU test: tools/sim_mmu_run.sh LOG TOP TEST SEED RANDINIT FILELISTS PARAMS...
SIM_MMU_RUN := $(TOOLS_DIR)/sim_mmu_run.sh

# Structural lint of the elaborated design
FLOW_HOME ?= /opt/orfs/flow
RAM_MACROS := $(FLOW_HOME)/platforms/asap7/verilog/fakeram7_64x256.sv
ELAB_CMD = gatesyn lint --top clb_top --rules chip --no-latches --ours $(RAM_MACROS) --empty-blackboxes -f rtl/clb.f
MMU_ELAB_CMD = gatesyn lint --top clb_mmu_top --rules chip --no-latches -f rtl/clb_mmu.f
HN_RAM_MACROS := $(RAM_MACROS) $(FLOW_HOME)/platforms/asap7/verilog/fakeram7_2048x39.v
HN_ELAB_CMD = gatesyn lint --top clb_hn_top --rules chip --no-latches --ours $(HN_RAM_MACROS) --empty-blackboxes -f rtl/clb_hn.f

# Synthesis and timing at the slow corner: $(SYNTH_CMD) out=DIR -GNAME=VALUE..
SYNTH_THREADS ?= 1
SYNTH_CMD = FLOW_HOME=$(FLOW_HOME) gatesyn $(TOOLS_DIR)/synth.tcl sdc=syn/constraints.sdc files=rtl/clb.f threads=$(SYNTH_THREADS)

# Simulation of one unit testbench: tools/sim_unit.sh LOG FILELIST TOP SEED DEFINES...
SIM_UNIT := $(TOOLS_DIR)/sim_unit.sh

# Synthesis and layout of the reduced build, judged on its reports: $(PNR_CMD) OUT_DIR
PNR_CORES ?= 4
PNR_CMD = FLOW_HOME=$(FLOW_HOME) PNR_CORES=$(PNR_CORES) $(TOOLS_DIR)/pnr.sh

# Equivalence of the routed netlist and the RTL: $(EQ_CMD) PNR_DIR
EQ_CMD = FLOW_HOME=$(FLOW_HOME) EQ_THREADS=$(PNR_CORES) $(TOOLS_DIR)/eq.sh

# Gate-level simulation from unknown values: $(GLS_CMD) PNR_DIR synth|routed TEST SEED [selftest]
GLS_CMD = FLOW_HOME=$(FLOW_HOME) $(TOOLS_DIR)/gls.sh
