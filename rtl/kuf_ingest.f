rtl/common/kuf_ram_sp.v
rtl/ingest/kuf_syndrome_buffer.v
rtl/ingest/kuf_ingest.v
rtl/ingest/kuf_ingest_path.v
