rtl/common/rp_secded_enc.sv
rtl/common/rp_secded_dec.sv
rtl/common/rp_tmr_reg.sv
rtl/common/rp_vote3.sv
rtl/common/rp_ram_sp.sv
rtl/common/rp_clk_gate.sv
rtl/common/rp_latch.sv
rtl/common/rp_latch_ram.sv
rtl/common/rp_sync.sv
rtl/common/rp_rst_sync.sv
rtl/array/rp_tile_ctrl.sv
rtl/array/rp_tile_maint.sv
rtl/array/rp_tile_mem.sv
rtl/array/rp_tile_switch.sv
rtl/array/rp_tile_compute.sv
rtl/array/rp_tile.sv
rtl/array/rp_array.sv
rtl/core/rp_cfg_table.sv
rtl/core/rp_fe_port.sv
rtl/core/rp_edge_reg.sv
rtl/core/rp_selftest.sv
rtl/core/rp_swap_ctrl.sv
rtl/core/rp_sequencer.sv
rtl/core/rp_seq_swap.sv
rtl/core/rp_cfg_store.sv
rtl/core/rp_upset_mon.sv
rtl/core/rp_i2c_target.sv
rtl/core/rp_regfile.sv
rtl/core/rp_egress.sv
rtl/core/rp_core.sv
