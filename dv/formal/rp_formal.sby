[tasks]
tmr tmr_model upset_all
tmr_bank tmr_model upset_all
seq seq_model
seq_cover seq_model
array upset_all array_model
array_cover upset_all array_model

[options]
tmr_model: mode prove
seq: mode prove
seq: depth 8
seq_cover: mode cover
seq_cover: depth 60
seq_cover: skip 16
array: mode prove
array_cover: mode cover
array_cover: depth 24

[engines]
tmr_model: abc pdr
seq: smtbmc yices
seq_cover: smtbmc yices
array: abc pdr
array_cover: smtbmc yices

[script]
tmr: read_slang -D SYNTHESIS -D FORMAL --top rp_formal_tmr rp_tmr_reg.sv rp_formal_tmr.sv
tmr_bank: read_slang -D SYNTHESIS -D FORMAL -G WIDTH=1 -G RESET_VALUE=0 --top rp_formal_tmr rp_tmr_reg.sv rp_formal_tmr.sv
tmr_model: prep -top rp_formal_tmr
seq: read_slang -D SYNTHESIS -D FORMAL -D RP_FORMAL_SMALL_MEM --top rp_formal_seq rp_pkg.sv rp_reg_pkg.sv rp_tmr_reg.sv rp_vote3.sv rp_secded_enc.sv rp_secded_dec.sv rp_clk_gate.sv rp_latch.sv rp_latch_ram.sv rp_cfg_table.sv rp_fe_port.sv rp_sequencer.sv rp_egress.sv rp_uplink_fmt.sv rp_formal_seq.sv
seq_cover: read_slang -D SYNTHESIS -D FORMAL -D RP_FORMAL_SMALL_MEM -D RP_COVER_QUIET_INIT --top rp_formal_seq rp_pkg.sv rp_reg_pkg.sv rp_tmr_reg.sv rp_vote3.sv rp_secded_enc.sv rp_secded_dec.sv rp_clk_gate.sv rp_latch.sv rp_latch_ram.sv rp_cfg_table.sv rp_fe_port.sv rp_sequencer.sv rp_egress.sv rp_uplink_fmt.sv rp_formal_seq.sv
seq_model: prep -top rp_formal_seq
array_model: read_slang -D SYNTHESIS -D FORMAL -D RP_FORMAL_SMALL_MEM --top rp_formal_array rp_pkg.sv rp_sched_pkg.sv rp_tmr_reg.sv rp_vote3.sv rp_secded_enc.sv rp_secded_dec.sv rp_ram_sp.sv rp_clk_gate.sv rp_tile_ctrl.sv rp_tile_maint.sv rp_tile_mem.sv rp_tile_switch.sv rp_tile_compute.sv rp_tile.sv rp_array.sv rp_formal_array.sv
array_model: prep -top rp_formal_array
flatten

# UPSETS
# Every bit of every copy gets its own value of upset_sel. The sequencer phase copies take 1
# to 21, and the array starts at 64 because its harness flips the sync and base copies on
# the values below that.
seq_model: mutate -list 100000 -mode inv -port Q -ctrl upset_sel 10 1 -o upset_phase.ys c:*u_sequencer.u_phase.copy*_r
seq_model: mutate -list 100000 -mode inv -port Q -ctrl upset_sel 10 22 -o upset_rest.ys c:*copy*_r c:*u_sequencer.u_phase.copy*_r %d
seq_model: script upset_phase.ys
seq_model: script upset_rest.ys
tmr_model: mutate -list 100000 -mode inv -port Q -ctrl upset_sel 4 1 -o upset_all.ys c:*copy*_r
# A copy register that is an array of copies or a struct is split into one cell per element,
# and the cell names end in the element, so the tiles need the second pattern.
array_model: mutate -list 100000 -mode inv -port Q -ctrl upset_sel 12 64 -o upset_all.ys c:*copy*_r c:*copy*_r\[*
upset_all: script upset_all.ys
opt_clean

[files]
rtl/pkg/rp_pkg.sv
rtl/pkg/rp_sched_pkg.sv
rtl/pkg/rp_reg_pkg.sv
rtl/common/rp_tmr_reg.sv
rtl/common/rp_vote3.sv
rtl/common/rp_secded_enc.sv
rtl/common/rp_secded_dec.sv
rtl/common/rp_clk_gate.sv
rtl/common/rp_latch.sv
rtl/common/rp_latch_ram.sv
rtl/core/rp_cfg_table.sv
rtl/core/rp_fe_port.sv
rtl/core/rp_sequencer.sv
rtl/core/rp_egress.sv
rtl/core/rp_uplink_fmt.sv
rtl/array/rp_tile_ctrl.sv
rtl/array/rp_tile_maint.sv
rtl/array/rp_tile_mem.sv
rtl/array/rp_tile_switch.sv
rtl/array/rp_tile_compute.sv
rtl/array/rp_tile.sv
rtl/array/rp_array.sv
dv/formal/rp_ram_sp.sv
dv/formal/rp_formal_tmr.sv
dv/formal/rp_formal_seq.sv
dv/formal/rp_formal_array.sv
