rtl/common/kuf_ram_sp.v
rtl/common/kuf_clock_gate.v
rtl/common/kuf_vertex_split.v
rtl/ingest/kuf_syndrome_buffer.v
rtl/ingest/kuf_ingest.v
rtl/ingest/kuf_ingest_path.v
rtl/csr/kuf_csr.v
rtl/wm/kuf_wm_stagger.v
rtl/wm/kuf_wm_streams.v
rtl/wm/kuf_wm_loader.v
rtl/wm/kuf_wm_tokens.v
rtl/wm/kuf_wm_sequencer.v
rtl/wm/kuf_window_manager.v
rtl/array/kuf_link_slice.v
rtl/array/kuf_tile_link.v
rtl/array/kuf_boundary_cell.v
rtl/array/kuf_tile_select.v
rtl/array/kuf_tile_update.v
rtl/array/kuf_tile.v
rtl/array/kuf_cmd_tree.v
rtl/array/kuf_or_tree.v
rtl/array/kuf_min_tree.v
rtl/array/kuf_token_tree.v
rtl/array/kuf_tile_decode.v
rtl/array/kuf_tile_array.v
rtl/peel/kuf_peel_cam.v
rtl/peel/kuf_peel_neighbour.v
rtl/peel/kuf_peel_reverse.v
rtl/peel/kuf_peel.v
rtl/commit/kuf_commit.v
rtl/commit/kuf_output.v
rtl/top/kuf_top.v
