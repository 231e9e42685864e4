rtl/checkers/kuf_commit_checker.sv
rtl/checkers/kuf_output_checker.sv
rtl/checkers/kuf_wm_checker.sv
rtl/checkers/kuf_peel_checker.sv
rtl/checkers/kuf_link_checker.sv
rtl/checkers/kuf_tile_checker.sv
rtl/checkers/kuf_ingest_checker.sv
rtl/checkers/kuf_buffer_checker.sv
rtl/checkers/kuf_csr_checker.sv
rtl/checkers/kuf_array_checker.sv
