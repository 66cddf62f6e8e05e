export DESIGN_NAME     = rp_encoder_top
export DESIGN_NICKNAME = rp_encoder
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
                         $(addprefix $(REPO_ROOT)/,$(shell cat $(REPO_ROOT)/rtl/core.f $(REPO_ROOT)/rtl/encoder.f))
export VERILOG_DEFINES = -D RP_SRAM_MACRO -D RP_CELL_LIB
export SDC_FILE        = $(ORFS_CONFIG)/encoder.sdc

include $(ORFS_CONFIG)/synth.mk
