-f rtl/kuf_tile.f
rtl/array/kuf_cmd_tree.v
rtl/array/kuf_or_tree.v
rtl/array/kuf_min_tree.v
rtl/array/kuf_token_tree.v
rtl/array/kuf_tile_decode.v
rtl/array/kuf_tile_array.v
