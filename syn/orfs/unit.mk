# One layout unit of the encoder, named by UNIT (for example make pnr-unit UNIT=rp_tile).
UNIT ?= rp_tile

export DESIGN_NAME     = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export PLATFORM        = ihp-sg13g2

REPO_ROOT   := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ORFS_CONFIG := $(REPO_ROOT)/syn/orfs

export PDK_ROOT  ?= /opt/pdk
export WORK_HOME ?= $(REPO_ROOT)/build/pnr/$(UNIT)
export NUM_CORES ?= $(shell nproc)
export TMPDIR     = /tmp

# SOURCES
# Every unit reads the union of both variants' file lists, and the flow elaborates DESIGN_NAME only.
UNIT_FILES := $(sort $(shell cat $(REPO_ROOT)/rtl/core.f $(REPO_ROOT)/rtl/encoder.f $(REPO_ROOT)/rtl/trigger.f))

export VERILOG_FILES   = $(REPO_ROOT)/rtl/pkg/rp_pkg.sv \
                         $(REPO_ROOT)/rtl/pkg/rp_sched_pkg.sv \
                         $(REPO_ROOT)/rtl/pkg/rp_reg_pkg.sv \
                         $(addprefix $(REPO_ROOT)/,$(UNIT_FILES))
export VERILOG_DEFINES = -D RP_SRAM_MACRO -D RP_CELL_LIB
export SDC_FILE        = $(ORFS_CONFIG)/unit.sdc
export UNIT_BUDGET_TCL = $(ORFS_CONFIG)/unit_budget.tcl

# FLOORPLAN PER UNIT
# Units with SRAMs get a fixed die around their macros, and the others are sized from their
# area. The smallest of them at 45 % still gives a core well over the 100 um that the IHP power
# ring needs, except the corner link register, which gets a fixed die.
ifeq ($(UNIT),rp_tile)
  # Two 256x64 macros, one on each long edge, with the logic between them.
  export DIE_AREA  = 0 0 900 770
  export CORE_AREA = 20 20 880 750
  # The SRAMs leave only the die margin at top and bottom, and port wires overflow it there.
  export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:*
else ifeq ($(UNIT),rp_raw_pipe)
  # Banks 0 and 2 share the bottom edge, 784 and 596 um wide, and bank 1 takes the top.
  SRAMS = RM_IHPSG13_1P_256x64_c2_bm_bist RM_IHPSG13_1P_256x48_c2_bm_bist
  export DIE_AREA  = 0 0 1480 640
  export CORE_AREA = 20 20 1460 620
  export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:*
else ifneq ($(filter rp_edge_reg rp_rst_sync,$(UNIT)),)
  # The corner register's 68 flops of about 49 um2 each would give a core of under 90 um at
  # 45 %, and the synchronizer's six far less.
  export DIE_AREA  = 0 0 160 160
  export CORE_AREA = 20 20 140 140
else
  export CORE_UTILIZATION ?= 45
  export CORE_MARGIN       = 20
  export CORE_ASPECT_RATIO = 1
endif

include $(ORFS_CONFIG)/synth.mk

# The resizer's rebuffering in timing-driven global placement stops on the egress (RSZ-2008,
# wire step options empty), so the egress is placed by wire length alone. Its paths run from
# its inputs to one register stage.
ifeq ($(UNIT),rp_egress)
  export GPL_TIMING_DRIVEN = 0
endif

ifneq ($(filter rp_tile rp_raw_pipe,$(UNIT)),)
  export MACRO_PLACEMENT_TCL = $(ORFS_CONFIG)/unit_macros.tcl
  export MACRO_PLACE_HALO    = 10 10
endif
export PDN_TCL = $(ORFS_CONFIG)/unit_pdn.tcl

# PLACEMENT AND TIMING
export PRE_FLOORPLAN_TCL    = $(ORFS_CONFIG)/unit_reset_off.tcl
export POST_FLOORPLAN_TCL   = $(ORFS_CONFIG)/unit_reset_on.tcl
export PRE_CTS_TCL          = $(ORFS_CONFIG)/unit_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(ORFS_CONFIG)/unit_hold.tcl
export PLACE_DENSITY     ?= 0.60
export CORNERS            = slow fast
# Hold is repaired on the global-route estimate, and the extracted routes lost up to 0.3 ns
# of it (the tile's sync inputs to its SRAM address pins ended at -0.088 ns after repair to
# 0.2 ns), so repair aims at 0.4 ns. The tile lost more on the same pins after repair to
# 0.4 ns (-0.022 ns on the maintenance sync to the weight SRAM address), so it aims at 0.6 ns.
ifeq ($(UNIT),rp_tile)
  export HOLD_SLACK_MARGIN = 0.6
else
  export HOLD_SLACK_MARGIN = 0.4
endif
export TNS_END_PERCENT    = 100
