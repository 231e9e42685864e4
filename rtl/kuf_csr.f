rtl/csr/kuf_csr.v
