rtl/common/kuf_ram_sp.v
rtl/common/kuf_vertex_split.v
rtl/wm/kuf_wm_stagger.v
rtl/wm/kuf_wm_streams.v
rtl/wm/kuf_wm_loader.v
rtl/wm/kuf_wm_tokens.v
rtl/wm/kuf_wm_sequencer.v
rtl/wm/kuf_window_manager.v
