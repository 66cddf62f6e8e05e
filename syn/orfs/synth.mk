# Synthesis settings shared by the tile and the encoder, as the flow runs them.
export SYNTH_HDL_FRONTEND    = slang
export SYNTH_ARGS            = -noabc
export SYNTH_HIERARCHICAL    = 1
export OPENROAD_HIERARCHICAL = 1
export ABC_AREA              = 1
export SYNTH_INSBUF          = 0

# Multipliers are mapped as radix-4 Booth with compressor trees. Setting these arguments
# also drops the Kogge-Stone carry map of the flow, so adders take the smaller Brent-Kung
# map of Yosys. The tile still meets 10.4 ns before placement with it.
export SYNTH_OPERATIONS_ARGS = -booth

# SRAM MACROS
# The tiles use the 256x64 macro; a design config adds its own before including this file.
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAMS   += RM_IHPSG13_1P_256x64_c2_bm_bist

export ADDITIONAL_LEFS      = $(foreach m,$(sort $(SRAMS)),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(sort $(SRAMS)),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(sort $(SRAMS)),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(sort $(SRAMS)),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS       = $(foreach m,$(sort $(SRAMS)),$(SRAM_DIR)/gds/$(m).gds)
