export DESIGN_NAME     = rp_tile
export DESIGN_NICKNAME = rp_tile
export PLATFORM        = ihp-sg13g2

REPO_ROOT   := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ORFS_CONFIG := $(REPO_ROOT)/syn/orfs

export PDK_ROOT  ?= /opt/pdk
export WORK_HOME ?= $(REPO_ROOT)/build/orfs
export NUM_CORES ?= 4
export TMPDIR     = /tmp

# SOURCES
TILE_FILES := $(filter-out %/rp_array.sv,$(shell cat $(REPO_ROOT)/rtl/array.f))

export VERILOG_FILES   = $(REPO_ROOT)/rtl/pkg/rp_pkg.sv \
                         $(REPO_ROOT)/rtl/pkg/rp_sched_pkg.sv \
                         $(addprefix $(REPO_ROOT)/,$(TILE_FILES))
export VERILOG_DEFINES = -D RP_SRAM_MACRO -D RP_CELL_LIB
export SDC_FILE        = $(ORFS_CONFIG)/tile.sdc

include $(ORFS_CONFIG)/synth.mk

# FLOORPLAN
export DIE_AREA            = 0 0 900 660
export CORE_AREA           = 20 20 880 640
export MACRO_PLACEMENT_TCL = $(ORFS_CONFIG)/tile_macros.tcl
export MACRO_PLACE_HALO    = 10 10
export PDN_TCL             = $(ORFS_CONFIG)/tile_pdn.tcl

# Keep the ports off the top and bottom edges, because the SRAMs leave only the die
# margin there and the port wires overflow that channel in global routing.
export PLACE_PINS_ARGS     = -exclude top:* -exclude bottom:*

# PLACEMENT AND TIMING
export PLACE_DENSITY     = 0.60
export CORNERS           = slow fast
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT   = 100
