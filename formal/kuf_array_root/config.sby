# Tile array proofs on the 3x3x4 instance. The reach tasks must fail: each
# shows that a message, a root update and late activity can happen at all
# under the harness assumptions, so the proofs are not vacuous.

[options]
mode prove
depth 6
multiclock on
timeout 1800

[engines]
smtbmc yices

[script]
plugin -i slang
read_verilog -formal kuf_formal_clock.v
read_slang -I. -DKUF_FORMAL_ROOT kuf_clock_gate.v kuf_link_slice.v kuf_tile_link.v kuf_boundary_cell.v kuf_tile.v kuf_cmd_tree.v kuf_or_tree.v kuf_min_tree.v kuf_token_tree.v kuf_tile_array.v kuf_array_formal.sv --top kuf_array_formal
prep -top kuf_array_formal
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../rtl/include/kuf_defs.vh
../rtl/common/kuf_clock_gate.v
../rtl/array/kuf_link_slice.v
../rtl/array/kuf_tile_link.v
../rtl/array/kuf_boundary_cell.v
../rtl/array/kuf_tile.v
../rtl/array/kuf_cmd_tree.v
../rtl/array/kuf_or_tree.v
../rtl/array/kuf_min_tree.v
../rtl/array/kuf_token_tree.v
../rtl/array/kuf_tile_array.v
../rtl/formal/kuf_formal_clock.v
../rtl/formal/kuf_array_formal.sv
