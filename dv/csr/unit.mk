# Register block testbench

CSR_BUILD := $(BUILD)/csr
CSR_SEEDS := 1 2 3 4
CSR_SOURCES := $(addprefix $(ROOT)/,$(shell cat rtl/kuf_csr.f)) $(ROOT)/rtl/checkers/kuf_csr_checker.sv

TEST_TARGETS += test-csr
LINT_BUILDS += kuf_csr
LINT_TOP_kuf_csr := kuf_csr

$(CSR_BUILD)/Vkuf_csr: $(CSR_SOURCES) dv/csr/tb_csr.cpp dv/common/kuf_check.h rtl/include/kuf_defs.vh
	$(call verilate_unit,$(CSR_BUILD),kuf_csr,$(CSR_SOURCES) $(ROOT)/dv/csr/tb_csr.cpp)

.PHONY: test-csr
test-csr: $(CSR_BUILD)/Vkuf_csr
	$(call run_seeds,$(CSR_BUILD)/Vkuf_csr,$(CSR_SEEDS))
