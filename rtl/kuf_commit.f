rtl/common/kuf_ram_sp.v
rtl/commit/kuf_commit.v
rtl/commit/kuf_output.v
