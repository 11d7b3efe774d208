# Calella-IOCB layout settings

CLB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Design
# CLB_TOP picks the block and CLB_SIZE its build, so that both tops share these settings.
CLB_TOP ?= clb_top
CLB_SIZE ?= large
CLB_NICKNAME_clb_top = clb
CLB_NICKNAME_clb_mmu_top = clb_mmu
CLB_FILES_clb_top = rtl/clb.f
CLB_FILES_clb_mmu_top = rtl/clb_mmu.f

export DESIGN_NAME = $(CLB_TOP)
export DESIGN_NICKNAME = $(CLB_NICKNAME_$(CLB_TOP))
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(CLB_ROOT)/,$(shell grep -v -e '^[[:space:]]*$$' -e '^[[:space:]]*//' -e '^[[:space:]]*\#' $(CLB_ROOT)/$(CLB_FILES_$(CLB_TOP))))
export SDC_FILE = $(CLB_ROOT)/syn/constraints.sdc

# Bridge build sizes
# make pnr sets CLB_SIZE=reduced, because the large build is too big to lay out here. The reduced size
# keeps the 256-bit data path, and each reorder buffer bank (9 lines) and the write buffer (8 lines)
# stay over the 4,096 bits at which the RAM wrapper changes from flops to macros.
CLB_PARAMS_clb_top_large = DATA_W 256 NUM_RD 96 NUM_WR 64 NUM_REGIONS 32
CLB_PARAMS_clb_top_reduced = DATA_W 256 NUM_RD 18 NUM_WR 8 NUM_REGIONS 2

# MMU build sizes
# The reduced MMU keeps the 256-bit data path and both TLB lookup ports, with every other count at
# the least the RTL takes. The TLB and walk cache need two entries for their pseudo-LRU tree. Each
# translation queue keeps two entries, because a one-entry queue is read through a one-bit index that
# can pass its end, which leaves an x in the reference of the equivalence check.
CLB_PARAMS_clb_mmu_top_large = DATA_W 256 ID_W 8 NUM_TLB 64 NUM_WC 32 NUM_WALK 4 NUM_AR 16 NUM_AW 16 \
  NUM_IDT 16 NUM_CTX 8
CLB_PARAMS_clb_mmu_top_reduced = DATA_W 256 ID_W 1 NUM_TLB 2 NUM_WC 2 NUM_WALK 2 NUM_AR 2 NUM_AW 2 \
  NUM_IDT 1 NUM_CTX 1
export VERILOG_TOP_PARAMS = $(CLB_PARAMS_$(CLB_TOP)_$(CLB_SIZE))

# Corners
export CORNER = WC
export CORNERS = WC BC

# RAM macros of the bridge
# The MMU holds no RAM, so it times with the cells alone.
ifeq ($(CLB_TOP),clb_top)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2

# The fakeram macros have no GDS
export GDS_ALLOW_EMPTY = fake.*
else
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES)
endif

# Floorplan
export CORE_UTILIZATION = 40

# Reset timing
# The SDC cuts the reset until its buffer tree exists. Placement builds that tree, so the cut is taken
# back before the clock tree and every later step times and repairs the reset paths.
export PRE_CTS_TCL = $(CLB_ROOT)/syn/reset_timing.tcl

# Per-corner figures
export POST_FINAL_REPORT_TCL = $(CLB_ROOT)/syn/final_report.tcl
