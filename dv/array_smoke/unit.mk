# Tile array smoke test: 3x3x4 with and without link slices, and the full array

ARRAY_SMOKE_BUILD := $(BUILD)/array_smoke
ARRAY_SMOKE_RTL := $(shell cat rtl/kuf_tile.f) $(shell grep -v '^-f' rtl/kuf_tile_array.f)
ARRAY_SMOKE_CHECKERS := rtl/checkers/kuf_array_checker.sv \
    $(wildcard rtl/checkers/kuf_link_checker.sv rtl/checkers/kuf_tile_checker.sv)
ARRAY_SMOKE_VARIANTS := small small_slices
ARRAY_SMOKE_PARAMS_small := -GROWS=3 -GSLOTS=3 -GLAYERS=4 -GLINK_SLICES=0
ARRAY_SMOKE_PARAMS_small_slices := -GROWS=3 -GSLOTS=3 -GLAYERS=4 -GLINK_SLICES=3
ARRAY_SMOKE_PARAMS_full := -GLINK_SLICES=0

# Every tile of the full array is its own specialization in the simulator
# (about 1.4 million lines of C++), so the C++ is compiled with light
# optimization. Even so the full build took 15 to 21 minutes with two jobs,
# which is why test-array-smoke-full stays out of the test target.
ARRAY_SMOKE_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

TEST_TARGETS += test-array-smoke
LINT_BUILDS += kuf_tile_array
LINT_TOP_kuf_tile_array := kuf_tile_array

# Lint is the gate for warnings, so the test build only reports them.
$(ARRAY_SMOKE_BUILD)/%/Vkuf_tile_array: $(ARRAY_SMOKE_RTL) $(ARRAY_SMOKE_CHECKERS) \
    dv/array_smoke/tb_array_smoke.cpp rtl/include/kuf_defs.vh rtl/kuf_tile_array.f rtl/kuf_tile.f
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build -j 2 --assert -Wno-fatal \
	    -Irtl/include --top-module kuf_tile_array $(ARRAY_SMOKE_PARAMS_$*) -Mdir $(@D) \
	    -CFLAGS -std=c++17 -MAKEFLAGS "$(ARRAY_SMOKE_OPT)" -o Vkuf_tile_array \
	    -f rtl/kuf_tile_array.f $(ARRAY_SMOKE_CHECKERS) $(ROOT)/dv/array_smoke/tb_array_smoke.cpp

.PHONY: test-array-smoke
test-array-smoke: $(foreach variant,$(ARRAY_SMOKE_VARIANTS),$(ARRAY_SMOKE_BUILD)/$(variant)/Vkuf_tile_array)
	@for variant in $(ARRAY_SMOKE_VARIANTS); do \
	    $(ARRAY_SMOKE_BUILD)/$$variant/Vkuf_tile_array || exit 1; \
	done

.PHONY: test-array-smoke-full
test-array-smoke-full: $(ARRAY_SMOKE_BUILD)/full/Vkuf_tile_array
	$(ARRAY_SMOKE_BUILD)/full/Vkuf_tile_array
