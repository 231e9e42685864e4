rtl/common/kuf_clock_gate.v
rtl/array/kuf_link_slice.v
rtl/array/kuf_tile_link.v
rtl/array/kuf_boundary_cell.v
rtl/array/kuf_tile_select.v
rtl/array/kuf_tile_update.v
rtl/array/kuf_tile.v
