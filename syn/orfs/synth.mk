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

# SRAM MACRO
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM     = RM_IHPSG13_1P_64x64_c2_bm_bist

export ADDITIONAL_LEFS      = $(SRAM_DIR)/lef/$(SRAM).lef
export ADDITIONAL_SLOW_LIBS = $(SRAM_DIR)/lib/$(SRAM)_slow_1p08V_125C.lib
export ADDITIONAL_TYP_LIBS  = $(SRAM_DIR)/lib/$(SRAM)_typ_1p20V_25C.lib
export ADDITIONAL_FAST_LIBS = $(SRAM_DIR)/lib/$(SRAM)_fast_1p32V_m55C.lib
export ADDITIONAL_GDS       = $(SRAM_DIR)/gds/$(SRAM).gds
