# Calella-IOCB layout settings, large build

CLB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Design
export DESIGN_NAME = clb_top
export DESIGN_NICKNAME = clb
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(CLB_ROOT)/,$(shell grep -v -e '^[[:space:]]*$$' -e '^[[:space:]]*//' -e '^[[:space:]]*\#' $(CLB_ROOT)/rtl/clb.f))
export VERILOG_TOP_PARAMS = DATA_W 256 NUM_RD 96 NUM_WR 64 NUM_REGIONS 32
export SDC_FILE = $(CLB_ROOT)/syn/constraints.sdc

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
