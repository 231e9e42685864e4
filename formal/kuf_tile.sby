# Per-tile progress proofs on any one tile of the 3x3x4 array, with the
# position roles of its row and column decode. The reach tasks must fail:
# they show that a tile can wait for its next scan and that a message can
# make an edge of weight 3 or more full.

[tasks]
tile_ack
tile_progress
reach_stall
reach_full

[options]
tile_ack: mode prove
tile_progress: mode prove
reach_stall: mode bmc
reach_stall: depth 60
reach_stall: expect fail
reach_full: mode bmc
reach_full: depth 60
reach_full: expect fail
multiclock on
timeout 600

[engines]
tile_ack: abc pdr
tile_progress: abc pdr
reach_stall: smtbmc yices
reach_full: smtbmc yices

[script]
plugin -i slang
read_verilog -formal kuf_formal_clock.v
tile_ack: read_slang -I. -DKUF_FORMAL_TILE_ACK kuf_clock_gate.v kuf_tile_select.v kuf_tile_update.v kuf_tile.v kuf_tile_decode.v kuf_formal_rules.sv kuf_tile_formal.sv --top kuf_tile_formal
tile_progress: read_slang -I. -DKUF_FORMAL_TILE_PROGRESS kuf_clock_gate.v kuf_tile_select.v kuf_tile_update.v kuf_tile.v kuf_tile_decode.v kuf_formal_rules.sv kuf_tile_formal.sv --top kuf_tile_formal
reach_stall: read_slang -I. -DKUF_FORMAL_REACH_STALL kuf_clock_gate.v kuf_tile_select.v kuf_tile_update.v kuf_tile.v kuf_tile_decode.v kuf_formal_rules.sv kuf_tile_formal.sv --top kuf_tile_formal
reach_full: read_slang -I. -DKUF_FORMAL_REACH_FULL kuf_clock_gate.v kuf_tile_select.v kuf_tile_update.v kuf_tile.v kuf_tile_decode.v kuf_formal_rules.sv kuf_tile_formal.sv --top kuf_tile_formal
prep -top kuf_tile_formal
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../rtl/include/kuf_defs.vh
../rtl/include/kuf_sizes.vh
../rtl/common/kuf_clock_gate.v
../rtl/array/kuf_tile_select.v
../rtl/array/kuf_tile_update.v
../rtl/array/kuf_tile.v
../rtl/array/kuf_tile_decode.v
../rtl/formal/kuf_formal_clock.v
../rtl/formal/kuf_formal_rules.sv
../rtl/formal/kuf_tile_formal.sv
