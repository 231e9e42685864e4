# Tile array proofs on the 3x3x4 instance. handshake assumes the completion
# lemmas of cpl_lemmas, because a read or contact job loads the message
# register and only those lemmas show that none meets a pending message. The
# reach tasks must fail: each shows that a message, a root update and late
# activity can happen at all under the harness assumptions, so the proofs are
# not vacuous.

[tasks]
handshake
root
completion_tree
reach_message
reach_root
reach_completion

[options]
handshake: mode prove
handshake: depth 8
root: mode prove
root: depth 6
completion_tree: mode prove
completion_tree: depth 12
reach_message: mode bmc
reach_root: mode bmc
reach_completion: mode bmc
reach_message: depth 60
reach_root: depth 60
reach_completion: depth 80
multiclock on
timeout 600
reach_message: expect fail
reach_root: expect fail
reach_completion: expect fail

[engines]
handshake: smtbmc yices
root: smtbmc yices
completion_tree: smtbmc yices
reach_message: abc bmc3
reach_root: abc bmc3
reach_completion: abc bmc3

[script]
plugin -i slang
read_verilog -formal kuf_formal_clock.v
handshake: read_slang -I. -DKUF_FORMAL_HANDSHAKE -DKUF_FORMAL_COMPLETION -DKUF_FORMAL_LEMMAS kuf_clock_gate.v kuf_link_slice.v kuf_tile_link.v kuf_boundary_cell.v kuf_tile_select.v kuf_tile_update.v kuf_tile.v kuf_cmd_tree.v kuf_or_tree.v kuf_min_tree.v kuf_token_tree.v kuf_tile_decode.v kuf_tile_array.v kuf_formal_rules.sv kuf_array_formal.sv --top kuf_array_formal
root: read_slang -I. -DKUF_FORMAL_ROOT kuf_clock_gate.v kuf_link_slice.v kuf_tile_link.v kuf_boundary_cell.v kuf_tile_select.v kuf_tile_update.v kuf_tile.v kuf_cmd_tree.v kuf_or_tree.v kuf_min_tree.v kuf_token_tree.v kuf_tile_decode.v kuf_tile_array.v kuf_formal_rules.sv kuf_array_formal.sv --top kuf_array_formal
completion_tree: read_slang -I. -DKUF_FORMAL_COMPLETION_TREE kuf_clock_gate.v kuf_link_slice.v kuf_tile_link.v kuf_boundary_cell.v kuf_tile_select.v kuf_tile_update.v kuf_tile.v kuf_cmd_tree.v kuf_or_tree.v kuf_min_tree.v kuf_token_tree.v kuf_tile_decode.v kuf_tile_array.v kuf_formal_rules.sv kuf_array_formal.sv --top kuf_array_formal
reach_message: read_slang -I. -DKUF_FORMAL_REACH_MESSAGE kuf_clock_gate.v kuf_link_slice.v kuf_tile_link.v kuf_boundary_cell.v kuf_tile_select.v kuf_tile_update.v kuf_tile.v kuf_cmd_tree.v kuf_or_tree.v kuf_min_tree.v kuf_token_tree.v kuf_tile_decode.v kuf_tile_array.v kuf_formal_rules.sv kuf_array_formal.sv --top kuf_array_formal
reach_root: read_slang -I. -DKUF_FORMAL_REACH_ROOT kuf_clock_gate.v kuf_link_slice.v kuf_tile_link.v kuf_boundary_cell.v kuf_tile_select.v kuf_tile_update.v kuf_tile.v kuf_cmd_tree.v kuf_or_tree.v kuf_min_tree.v kuf_token_tree.v kuf_tile_decode.v kuf_tile_array.v kuf_formal_rules.sv kuf_array_formal.sv --top kuf_array_formal
reach_completion: read_slang -I. -DKUF_FORMAL_REACH_COMPLETION kuf_clock_gate.v kuf_link_slice.v kuf_tile_link.v kuf_boundary_cell.v kuf_tile_select.v kuf_tile_update.v kuf_tile.v kuf_cmd_tree.v kuf_or_tree.v kuf_min_tree.v kuf_token_tree.v kuf_tile_decode.v kuf_tile_array.v kuf_formal_rules.sv kuf_array_formal.sv --top kuf_array_formal
prep -top kuf_array_formal
flatten
techmap t:$shiftx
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
../rtl/formal/kuf_formal_clock.v
../rtl/formal/kuf_formal_rules.sv
../rtl/formal/kuf_array_formal.sv
