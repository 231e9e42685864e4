# The register block against the release 1.2 copy that make extracts from
# the history, both from reset, with LEAK never written and no flagged round

[options]
mode prove

[engines]
abc pdr

[script]
plugin -i slang
read_slang -I. kuf_csr_release.v kuf_csr.v kuf_csr_release_miter.sv --top kuf_csr_release_miter
prep -top kuf_csr_release_miter
flatten
techmap t:$shiftx
setundef -anyseq

[files]
kuf_defs.vh
kuf_sizes.vh
kuf_csr_release.v
kuf_csr.v
kuf_csr_release_miter.sv
