`verilator_config
// Widths of the tile's compares with parameters that the command line sized
lint_off -rule WIDTHTRUNC -file "*rtl/array/kuf_tile.v" -match "*'ID_*"
lint_off -rule WIDTHEXPAND -file "*rtl/array/kuf_tile.v" -match "*VARREF 'acc_*"
