# Calella-IOCB layout settings

CLB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Design
export DESIGN_NAME = clb_top
export DESIGN_NICKNAME = clb
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(CLB_ROOT)/,$(shell grep -v -e '^[[:space:]]*$$' -e '^[[:space:]]*//' -e '^[[:space:]]*\#' $(CLB_ROOT)/rtl/clb.f))
export SDC_FILE = $(CLB_ROOT)/syn/constraints.sdc

# Build size
# make pnr sets CLB_SIZE=reduced, because the large build is too big to lay out here. The reduced size
# keeps the 256-bit data path, and each reorder buffer bank (9 lines) and the write buffer (8 lines)
# stay over the 4,096 bits at which the RAM wrapper changes from flops to macros.
CLB_SIZE ?= large
CLB_PARAMS_large = DATA_W 256 NUM_RD 96 NUM_WR 64 NUM_REGIONS 32
CLB_PARAMS_reduced = DATA_W 256 NUM_RD 18 NUM_WR 8 NUM_REGIONS 2
export VERILOG_TOP_PARAMS = $(CLB_PARAMS_$(CLB_SIZE))

# Corners
export CORNER = WC
export CORNERS = WC BC

# RAM macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2

# The fakeram macros have no GDS
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION = 40

# Reset timing
# The SDC cuts the reset until its buffer tree exists. Placement builds that tree, so the cut is taken
# back before the clock tree and every later step times and repairs the reset paths.
export PRE_CTS_TCL = $(CLB_ROOT)/syn/reset_timing.tcl

# Per-corner figures
export POST_FINAL_REPORT_TCL = $(CLB_ROOT)/syn/final_report.tcl
