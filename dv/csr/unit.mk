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

# With LEAK never written the block is cycle-exact with the last register
# block before LEAK, which the proof takes from the history
CSR_RELEASE := 9714d64
CSR_RELEASE_WORK := $(CSR_BUILD)/release

.PHONY: prove-csr-release
prove-csr-release:
	@rm -rf $(CSR_RELEASE_WORK)
	@mkdir -p $(CSR_RELEASE_WORK)/src
	git show $(CSR_RELEASE):rtl/csr/kuf_csr.v > $(CSR_RELEASE_WORK)/release.v
	sed 's/^module kuf_csr #(/module kuf_csr_release #(/' $(CSR_RELEASE_WORK)/release.v \
	  > $(CSR_RELEASE_WORK)/src/kuf_csr_release.v
	@grep -q '^module kuf_csr_release #(' $(CSR_RELEASE_WORK)/src/kuf_csr_release.v
	cp rtl/csr/kuf_csr.v rtl/include/kuf_defs.vh rtl/include/kuf_sizes.vh \
	  dv/csr/kuf_csr_release_miter.sv dv/csr/kuf_csr_release.sby $(CSR_RELEASE_WORK)/src/
	cd $(CSR_RELEASE_WORK)/src && MAKEFLAGS= $(SBY) -f -d $(CSR_RELEASE_WORK)/proof kuf_csr_release.sby
