`verilator_config
// Parameters set on the command line get a 32-bit size, so the localparams
// and compares that the array and tile derive from them warn in this build
// only. The full-size build, with unsized defaults, lints clean.
lint_off -rule WIDTHTRUNC -file "*rtl/array/kuf_tile_array.v" -match "*'ID_BASE'*"
lint_off -rule WIDTHTRUNC -file "*rtl/array/kuf_tile_decode.v" -match "*'FIRST'*"
lint_off -rule WIDTHTRUNC -file "*rtl/array/kuf_tile_decode.v" -match "*'NEXT'*"
lint_off -rule WIDTHEXPAND -file "*rtl/array/kuf_tile_select.v" -match "*VARREF 'acc_layer'*"
