rtl/common/kuf_ram_sp.v
rtl/common/kuf_vertex_split.v
rtl/peel/kuf_peel_cam.v
rtl/peel/kuf_peel_neighbour.v
rtl/peel/kuf_peel_reverse.v
rtl/peel/kuf_peel.v
