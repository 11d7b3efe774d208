# Calella-IOCB build targets

TOOLS_DIR := tools
include $(TOOLS_DIR)/tools.mk

BUILD_DIR ?= build
PNR_DIR = $(BUILD_DIR)/pnr
PNR_MMU_DIR = $(BUILD_DIR)/pnr_mmu
LARGE := -GDATA_W=256 -GNUM_RD=96 -GNUM_WR=64 -GNUM_REGIONS=32
SMALL := -GDATA_W=128 -GNUM_RD=48 -GNUM_WR=32 -GNUM_REGIONS=16
VERILATOR_LINT := verilator --lint-only -Wall --top-module clb_top rtl/lint.vlt -f rtl/clb.f
SLANG_LINT := slang --top clb_top -f rtl/clb.f
MMU_LARGE := -GDATA_W=256 -GID_W=8 -GNUM_TLB=64 -GNUM_WC=32 -GNUM_WALK=4 -GNUM_AR=16 -GNUM_AW=16 -GNUM_IDT=16 -GNUM_CTX=8
MMU_SMALL := -GDATA_W=128 -GID_W=8 -GNUM_TLB=32 -GNUM_WC=16 -GNUM_WALK=2 -GNUM_AR=8 -GNUM_AW=8 -GNUM_IDT=8 -GNUM_CTX=8
MMU_VERILATOR_LINT := verilator --lint-only -Wall --top-module clb_mmu_top rtl/lint.vlt -f rtl/clb_mmu.f
MMU_SLANG_LINT := slang --top clb_mmu_top -f rtl/clb_mmu.f
HN_LARGE := -GDATA_W=256 -GNUM_IO=2 -GNUM_CPU=4 -GNUM_HT=128 -GNUM_EVT=8 -GSF_SETS=2048 -GSF_WAYS=8
HN_SMALL := -GDATA_W=128 -GNUM_IO=1 -GNUM_CPU=2 -GNUM_HT=64 -GNUM_EVT=4 -GSF_SETS=2048 -GSF_WAYS=4
HN_VERILATOR_LINT := verilator --lint-only -Wall --top-module clb_hn_top rtl/lint.vlt -f rtl/clb_hn.f
HN_SLANG_LINT := slang --top clb_hn_top -f rtl/clb_hn.f

.PHONY: all lint test test-unit elab coverage formal mutants synth pnr eq gls model clean \
  pnr-bridge pnr-mmu eq-bridge eq-mmu gls-bridge gls-mmu lint-hn elab-hn

all: lint test elab

# Lint both builds with both readers
lint: lint-hn
	@echo "lint: verilator, large build"
	$(VERILATOR_LINT) $(LARGE)
	@echo "lint: verilator, small build"
	$(VERILATOR_LINT) $(SMALL)
	@echo "lint: slang, large build"
	$(SLANG_LINT) $(LARGE)
	@echo "lint: slang, small build"
	$(SLANG_LINT) $(SMALL)
	@echo "lint: verilator, MMU large build"
	$(MMU_VERILATOR_LINT) $(MMU_LARGE)
	@echo "lint: verilator, MMU small build"
	$(MMU_VERILATOR_LINT) $(MMU_SMALL)
	@echo "lint: slang, MMU large build"
	$(MMU_SLANG_LINT) $(MMU_LARGE)
	@echo "lint: slang, MMU small build"
	$(MMU_SLANG_LINT) $(MMU_SMALL)

# Lint both builds of the home node with both readers
lint-hn:
	@echo "lint: verilator, home node large build"
	$(HN_VERILATOR_LINT) $(HN_LARGE)
	@echo "lint: verilator, home node small build"
	$(HN_VERILATOR_LINT) $(HN_SMALL)
	@echo "lint: slang, home node large build"
	$(HN_SLANG_LINT) $(HN_LARGE)
	@echo "lint: slang, home node small build"
	$(HN_SLANG_LINT) $(HN_SMALL)

# Run the unit and top-level tests. Called together with coverage, the runs that coverage
# measures in Verilator are left to it.
LEAVE_TO_COVERAGE := $(if $(filter coverage,$(MAKECMDGOALS)),1,0)

test: test-unit
	@mkdir -p $(BUILD_DIR)/test
	OUT_DIR=$(BUILD_DIR)/test SIM_RUN=$(SIM_RUN) SIM_MMU_RUN=$(SIM_MMU_RUN) \
	  LEAVE_TO_COVERAGE=$(LEAVE_TO_COVERAGE) dv/run_regress.sh

# Run the write tracker's, the walker's and the home node data buffer's own testbenches in both builds
test-unit:
	@mkdir -p $(BUILD_DIR)/test
	@echo "unit: clb_wr_trk, large build"
	$(SIM_UNIT) $(BUILD_DIR)/test/clb_wr_trk_large.log dv/unit/clb_wr_trk_tb.f clb_wr_trk_tb 1
	grep -q "^PASS clb_wr_trk_tb" $(BUILD_DIR)/test/clb_wr_trk_large.log
	@echo "unit: clb_wr_trk, small build"
	$(SIM_UNIT) $(BUILD_DIR)/test/clb_wr_trk_small.log dv/unit/clb_wr_trk_tb.f clb_wr_trk_tb 2 -DCLB_SMALL
	grep -q "^PASS clb_wr_trk_tb" $(BUILD_DIR)/test/clb_wr_trk_small.log
	@echo "unit: clb_mmu_ptw, large build"
	$(SIM_UNIT) $(BUILD_DIR)/test/clb_mmu_ptw_large.log dv/unit/clb_mmu_ptw_tb.f clb_mmu_ptw_tb 1
	grep -q "^PASS clb_mmu_ptw_tb" $(BUILD_DIR)/test/clb_mmu_ptw_large.log
	@echo "unit: clb_mmu_ptw, small build"
	$(SIM_UNIT) $(BUILD_DIR)/test/clb_mmu_ptw_small.log dv/unit/clb_mmu_ptw_tb.f clb_mmu_ptw_tb 2 -DCLB_SMALL
	grep -q "^PASS clb_mmu_ptw_tb" $(BUILD_DIR)/test/clb_mmu_ptw_small.log
	@echo "unit: clb_hn_dbuf, large build"
	$(SIM_UNIT) $(BUILD_DIR)/test/clb_hn_dbuf_large.log dv/unit/clb_hn_dbuf_tb.f clb_hn_dbuf_tb 1
	grep -q "^PASS clb_hn_dbuf_tb" $(BUILD_DIR)/test/clb_hn_dbuf_large.log
	@echo "unit: clb_hn_dbuf, small build"
	$(SIM_UNIT) $(BUILD_DIR)/test/clb_hn_dbuf_small.log dv/unit/clb_hn_dbuf_tb.f clb_hn_dbuf_tb 2 -DCLB_SMALL
	grep -q "^PASS clb_hn_dbuf_tb" $(BUILD_DIR)/test/clb_hn_dbuf_small.log

# Check the elaborated design for latches, loops and bad nets
elab: elab-hn
	@echo "elab: large build"
	$(ELAB_CMD) $(LARGE)
	@echo "elab: small build"
	$(ELAB_CMD) $(SMALL)
	@echo "elab: MMU large build"
	$(MMU_ELAB_CMD) $(MMU_LARGE)
	@echo "elab: MMU small build"
	$(MMU_ELAB_CMD) $(MMU_SMALL)

# Check the elaborated home node for latches, loops and bad nets
elab-hn:
	@echo "elab: home node large build"
	$(HN_ELAB_CMD) $(HN_LARGE)
	@echo "elab: home node small build"
	$(HN_ELAB_CMD) $(HN_SMALL)

# Home node units whose mutants run: a unit joins once every row of its share is caught or waived
HN_MUT_UNITS := clb_hn_io_port clb_hn_cpu_port clb_hn_ingress clb_hn_sf clb_hn_pipe clb_hn_trk clb_hn_snp clb_hn_dbuf clb_hn_mem \
  clb_hn_rsp clb_hn_regs

# Plant each deliberate test bug of the three tops in a copy of the RTL and run its test
mutants:
	@mkdir -p $(BUILD_DIR)/mutants $(BUILD_DIR)/mutants_mmu $(BUILD_DIR)/mutants_hn
	dv/mutants/run.sh $(BUILD_DIR)/mutants
	MUT_TABLE=dv/mutants/mmu_mutants.tsv MUT_WAIVERS=dv/mutants/mmu_waivers.tsv dv/mutants/run.sh $(BUILD_DIR)/mutants_mmu
	MUT_TABLE=dv/mutants/hn_mutants.tsv MUT_WAIVERS=dv/mutants/hn_waivers.tsv MUT_UNITS="$(HN_MUT_UNITS)" \
	  dv/mutants/run.sh $(BUILD_DIR)/mutants_hn

# Measure line, branch and cover point coverage of both builds of both tops in Verilator, and
# judge the runs against their lists
coverage:
	@mkdir -p $(BUILD_DIR)/coverage
	dv/coverage/run.sh $(BUILD_DIR)/coverage

# Run bounded checks of the top-level properties and the unit assertions at the formal size
formal:
	formal/run.sh

# Synthesize the large builds of both tops and time them at the slow corner
synth:
	@mkdir -p $(BUILD_DIR)/synth $(BUILD_DIR)/synth_mmu
	$(SYNTH_CMD) out=$(BUILD_DIR)/synth $(LARGE)
	$(SYNTH_CMD) out=$(BUILD_DIR)/synth_mmu top=clb_mmu_top files=rtl/clb_mmu.f $(MMU_LARGE)

# Synthesize and lay out the reduced builds of both tops, and check the routed layouts (outside CI)
pnr: pnr-bridge pnr-mmu

pnr-bridge:
	$(PNR_CMD) $(PNR_DIR)

pnr-mmu:
	CLB_TOP=clb_mmu_top $(PNR_CMD) $(PNR_MMU_DIR)

# Prove the routed netlists of make pnr equal to their RTL
eq: eq-bridge eq-mmu

eq-bridge:
	$(EQ_CMD) $(PNR_DIR)

eq-mmu:
	$(EQ_CMD) $(PNR_MMU_DIR)

# Run tests on the netlists of make pnr from unknown values, and show that the X check fires
gls: gls-bridge gls-mmu

gls-bridge:
	$(GLS_CMD) $(PNR_DIR) synth test_smoke 1
	$(GLS_CMD) $(PNR_DIR) synth link_oldest_retried 1
	$(GLS_CMD) $(PNR_DIR) routed test_smoke 1
	$(GLS_CMD) $(PNR_DIR) synth test_smoke 1 selftest

gls-mmu:
	$(GLS_CMD) $(PNR_MMU_DIR) synth mmu_smoke 1
	$(GLS_CMD) $(PNR_MMU_DIR) synth mmu_rand_nested 1
	$(GLS_CMD) $(PNR_MMU_DIR) routed mmu_smoke 1
	$(GLS_CMD) $(PNR_MMU_DIR) routed mmu_rand_nested 1
	$(GLS_CMD) $(PNR_MMU_DIR) synth mmu_smoke 1 selftest

# Run the protocol models (outside CI)
model:
	model/run.sh $(BUILD_DIR)/model

clean:
	rm -rf $(BUILD_DIR)
