# Completion proofs on the whole 3x3x4 array with its trees and links, on a
# model whose clock gates are flip-flop enables (ungate.tcl). cpl_lemmas
# proves the lemmas and the bound after LOAD and PEEL, contact beats
# included, by k-induction over 12 cycles. cpl_grow assumes those lemmas and
# proves by k-induction over 6 cycles that at rest in GROW no tile measure
# rises or passes its maximum and that some tile measure falls at least every
# second cycle until the array is still. The GROW bound is the sum of the
# nine tile measures, which is taken by hand. The _s1 tasks do the same with
# one retiming slice per link (cpl_grow_s1 over 8 cycles). The reach tasks
# must fail: the root still active in the sixth cycle after LOAD or PEEL,
# GROW still busy in the eighth cycle of rest, and a GROW cycle in which no
# tile measure falls, so the bound, the GROW proof and the step of two cycles
# all matter.

[tasks]
cpl_lemmas
cpl_grow
cpl_lemmas_s1
cpl_grow_s1
reach_cpl_idle
reach_cpl_grow
reach_cpl_step

[options]
cpl_lemmas: mode prove
cpl_lemmas: depth 12
cpl_grow: mode prove
cpl_grow: depth 6
cpl_lemmas_s1: mode prove
cpl_lemmas_s1: depth 12
cpl_grow_s1: mode prove
cpl_grow_s1: depth 8
reach_cpl_idle: mode bmc
reach_cpl_idle: depth 24
reach_cpl_grow: mode bmc
reach_cpl_grow: depth 30
reach_cpl_step: mode bmc
reach_cpl_step: depth 40
reach_cpl_idle: expect fail
reach_cpl_grow: expect fail
reach_cpl_step: expect fail
timeout 600

[engines]
cpl_lemmas: smtbmc --basecase yices
cpl_lemmas: smtbmc --induction yices
cpl_grow: smtbmc --basecase yices
cpl_grow: smtbmc --induction yices
cpl_lemmas_s1: smtbmc --basecase yices
cpl_lemmas_s1: smtbmc --induction yices
cpl_grow_s1: smtbmc --basecase yices
cpl_grow_s1: smtbmc --induction yices
reach_cpl_idle: abc bmc3
reach_cpl_idle: smtbmc yices
reach_cpl_grow: abc bmc3
reach_cpl_grow: smtbmc yices
reach_cpl_step: abc bmc3
reach_cpl_step: smtbmc yices

[script]
plugin -i slang
cpl_lemmas: read_slang -I. -DKUF_FORMAL_UNGATED -DKUF_FORMAL_COMPLETION -DKUF_FORMAL_CPL_IDLE kuf_clock_gate.v kuf_link_slice.v kuf_tile_link.v kuf_boundary_cell.v kuf_tile_select.v kuf_tile_update.v kuf_tile.v kuf_cmd_tree.v kuf_or_tree.v kuf_min_tree.v kuf_token_tree.v kuf_tile_decode.v kuf_tile_array.v kuf_formal_rules.sv kuf_formal_budget.sv kuf_array_formal.sv --top kuf_array_formal
cpl_grow: read_slang -I. -DKUF_FORMAL_UNGATED -DKUF_FORMAL_COMPLETION -DKUF_FORMAL_LEMMAS -DKUF_FORMAL_CPL_GROW kuf_clock_gate.v kuf_link_slice.v kuf_tile_link.v kuf_boundary_cell.v kuf_tile_select.v kuf_tile_update.v kuf_tile.v kuf_cmd_tree.v kuf_or_tree.v kuf_min_tree.v kuf_token_tree.v kuf_tile_decode.v kuf_tile_array.v kuf_formal_rules.sv kuf_formal_budget.sv kuf_array_formal.sv --top kuf_array_formal
cpl_lemmas_s1: read_slang -I. -DKUF_FORMAL_UNGATED -DKUF_FORMAL_COMPLETION -DKUF_FORMAL_CPL_IDLE -G LINK_SLICES=1 kuf_clock_gate.v kuf_link_slice.v kuf_tile_link.v kuf_boundary_cell.v kuf_tile_select.v kuf_tile_update.v kuf_tile.v kuf_cmd_tree.v kuf_or_tree.v kuf_min_tree.v kuf_token_tree.v kuf_tile_decode.v kuf_tile_array.v kuf_formal_rules.sv kuf_formal_budget.sv kuf_array_formal.sv --top kuf_array_formal
cpl_grow_s1: read_slang -I. -DKUF_FORMAL_UNGATED -DKUF_FORMAL_COMPLETION -DKUF_FORMAL_LEMMAS -DKUF_FORMAL_CPL_GROW -G LINK_SLICES=1 kuf_clock_gate.v kuf_link_slice.v kuf_tile_link.v kuf_boundary_cell.v kuf_tile_select.v kuf_tile_update.v kuf_tile.v kuf_cmd_tree.v kuf_or_tree.v kuf_min_tree.v kuf_token_tree.v kuf_tile_decode.v kuf_tile_array.v kuf_formal_rules.sv kuf_formal_budget.sv kuf_array_formal.sv --top kuf_array_formal
reach_cpl_idle: read_slang -I. -DKUF_FORMAL_UNGATED -DKUF_FORMAL_COMPLETION -DKUF_FORMAL_NO_LEMMAS -DKUF_FORMAL_REACH_CPL_IDLE kuf_clock_gate.v kuf_link_slice.v kuf_tile_link.v kuf_boundary_cell.v kuf_tile_select.v kuf_tile_update.v kuf_tile.v kuf_cmd_tree.v kuf_or_tree.v kuf_min_tree.v kuf_token_tree.v kuf_tile_decode.v kuf_tile_array.v kuf_formal_rules.sv kuf_formal_budget.sv kuf_array_formal.sv --top kuf_array_formal
reach_cpl_grow: read_slang -I. -DKUF_FORMAL_UNGATED -DKUF_FORMAL_COMPLETION -DKUF_FORMAL_NO_LEMMAS -DKUF_FORMAL_CPL_GROW -DKUF_FORMAL_REACH_CPL_GROW=8 kuf_clock_gate.v kuf_link_slice.v kuf_tile_link.v kuf_boundary_cell.v kuf_tile_select.v kuf_tile_update.v kuf_tile.v kuf_cmd_tree.v kuf_or_tree.v kuf_min_tree.v kuf_token_tree.v kuf_tile_decode.v kuf_tile_array.v kuf_formal_rules.sv kuf_formal_budget.sv kuf_array_formal.sv --top kuf_array_formal
reach_cpl_step: read_slang -I. -DKUF_FORMAL_UNGATED -DKUF_FORMAL_COMPLETION -DKUF_FORMAL_NO_LEMMAS -DKUF_FORMAL_CPL_GROW -DKUF_FORMAL_REACH_CPL_STEP=6 kuf_clock_gate.v kuf_link_slice.v kuf_tile_link.v kuf_boundary_cell.v kuf_tile_select.v kuf_tile_update.v kuf_tile.v kuf_cmd_tree.v kuf_or_tree.v kuf_min_tree.v kuf_token_tree.v kuf_tile_decode.v kuf_tile_array.v kuf_formal_rules.sv kuf_formal_budget.sv kuf_array_formal.sv --top kuf_array_formal
prep -top kuf_array_formal
flatten
techmap t:$shiftx
tcl ungate.tcl
setundef -anyseq

[files]
../rtl/include/kuf_defs.vh
../rtl/include/kuf_sizes.vh
../rtl/include/kuf_tree.vh
../rtl/common/kuf_clock_gate.v
../rtl/array/kuf_link_slice.v
../rtl/array/kuf_tile_link.v
../rtl/array/kuf_boundary_cell.v
../rtl/array/kuf_tile_select.v
../rtl/array/kuf_tile_update.v
../rtl/array/kuf_tile.v
../rtl/array/kuf_cmd_tree.v
../rtl/array/kuf_or_tree.v
../rtl/array/kuf_min_tree.v
../rtl/array/kuf_token_tree.v
../rtl/array/kuf_tile_decode.v
../rtl/array/kuf_tile_array.v
../rtl/formal/kuf_formal_rules.sv
../rtl/formal/kuf_formal_budget.sv
../rtl/formal/kuf_array_formal.sv
ungate.tcl
