# Commit unit and correction output testbench

COMMIT_BUILD := $(BUILD)/commit
COMMIT_SEEDS := 1 2 3 4
COMMIT_SOURCES := $(shell sed 's/^/$(subst /,\/,$(ROOT))\//' rtl/kuf_commit.f) \
    rtl/checkers/kuf_commit_checker.sv rtl/checkers/kuf_output_checker.sv \
    dv/commit/kuf_commit_tb.sv

TEST_TARGETS += test-commit
LINT_BUILDS += kuf_commit kuf_top
LINT_TOP_kuf_commit := kuf_commit
LINT_TOP_kuf_top := kuf_top

$(COMMIT_BUILD)/Vkuf_commit_tb: $(COMMIT_SOURCES) dv/commit/tb_commit.cpp rtl/include/kuf_defs.vh
	$(call verilate_unit,$(COMMIT_BUILD),kuf_commit_tb,$(COMMIT_SOURCES) $(ROOT)/dv/commit/tb_commit.cpp)

.PHONY: test-commit
test-commit: $(COMMIT_BUILD)/Vkuf_commit_tb
	$(call run_seeds,$(COMMIT_BUILD)/Vkuf_commit_tb,$(COMMIT_SEEDS))
