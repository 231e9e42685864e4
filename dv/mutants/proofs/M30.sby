# Row M30 of the mutant table, proved equivalent to the unmodified tile.
#
# M30 turns the default arm of the scan update (a scan in the IDLE phase)
# into a write. s1_write is cleared whenever stage 1 holds no valid job, and
# the kind of a scan has exactly four values, so the mutant and the design
# differ only in states where stage 1 holds a valid scan of the IDLE phase.
# This task proves, with every tile input free, that the unmodified tile never
# reaches such a state. Both machines therefore take the same steps from
# reset, and their outputs agree in every cycle. The reach task must fail,
# which shows that scans do reach stage 1 in this harness.

[tasks]
proof
reach

[options]
proof: mode prove
reach: mode bmc
reach: depth 24
reach: expect fail
multiclock on

[engines]
proof: abc pdr
reach: smtbmc yices

[script]
plugin -i slang
read_verilog -formal kuf_formal_clock.v
proof: read_slang -I. kuf_clock_gate.v kuf_tile_select.v kuf_tile_update.v kuf_tile.v kuf_tile_scan_formal.sv --top kuf_tile_scan_formal
reach: read_slang -I. -DKUF_PROOF_REACH kuf_clock_gate.v kuf_tile_select.v kuf_tile_update.v kuf_tile.v kuf_tile_scan_formal.sv --top kuf_tile_scan_formal
prep -top kuf_tile_scan_formal
flatten
techmap t:$shiftx
setundef -anyseq

[files]
../../../rtl/include/kuf_defs.vh
../../../rtl/include/kuf_sizes.vh
../../../rtl/common/kuf_clock_gate.v
../../../rtl/array/kuf_tile_select.v
../../../rtl/array/kuf_tile_update.v
../../../rtl/array/kuf_tile.v
../../../rtl/formal/kuf_formal_clock.v
kuf_tile_scan_formal.sv
