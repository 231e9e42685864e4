# Register block testbench

CSR_BUILD := $(BUILD)/csr
CSR_SEEDS := 1 2 3 4
CSR_SOURCES := $(addprefix $(ROOT)/,$(shell cat rtl/kuf_csr.f)) $(ROOT)/rtl/checkers/kuf_csr_checker.sv

TEST_TARGETS += test-csr
LINT_BUILDS += kuf_csr
LINT_TOP_kuf_csr := kuf_csr

$(CSR_BUILD)/Vkuf_csr: $(CSR_SOURCES) dv/csr/tb_csr.cpp rtl/include/kuf_defs.vh
	@mkdir -p $(CSR_BUILD)
	$(VERILATOR) --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	    -Irtl/include --top-module kuf_csr -Mdir $(CSR_BUILD) \
	    -CFLAGS "$(CXXFLAGS_DV)" -o Vkuf_csr \
	    $(CSR_SOURCES) $(ROOT)/dv/csr/tb_csr.cpp

.PHONY: test-csr
test-csr: $(CSR_BUILD)/Vkuf_csr
	@for seed in $(CSR_SEEDS); do \
	    $(CSR_BUILD)/Vkuf_csr +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	done
