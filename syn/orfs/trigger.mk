export DESIGN_NAME     = rp_trigger_top
export DESIGN_NICKNAME = rp_trigger
export PLATFORM        = ihp-sg13g2

REPO_ROOT   := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
ORFS_CONFIG := $(REPO_ROOT)/syn/orfs

export PDK_ROOT  ?= /opt/pdk
export WORK_HOME ?= $(REPO_ROOT)/build/orfs
export NUM_CORES ?= 4
export TMPDIR     = /tmp

# SOURCES
export VERILOG_FILES   = $(REPO_ROOT)/rtl/pkg/rp_pkg.sv \
                         $(REPO_ROOT)/rtl/pkg/rp_sched_pkg.sv \
                         $(REPO_ROOT)/rtl/pkg/rp_reg_pkg.sv \
                         $(addprefix $(REPO_ROOT)/,$(shell cat $(REPO_ROOT)/rtl/core.f $(REPO_ROOT)/rtl/trigger.f))
export VERILOG_DEFINES = -D RP_SRAM_MACRO -D RP_CELL_LIB
export SDC_FILE        = $(ORFS_CONFIG)/trigger.sdc

# The raw-frame store uses two 256x64 macros and one 256x48 macro
SRAMS = RM_IHPSG13_1P_256x64_c2_bm_bist RM_IHPSG13_1P_256x48_c2_bm_bist

include $(ORFS_CONFIG)/synth.mk
