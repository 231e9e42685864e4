# Tile array testbench against the reference model, link slices 0 and 3

ARRAY_BUILD    := $(BUILD)/array
ARRAY_RTL      := $(wildcard rtl/kuf_tile_array.f rtl/kuf_tile.f rtl/array/*.v rtl/common/*.v)
ARRAY_CHECKERS := rtl/checkers/kuf_array_checker.sv \
    $(wildcard rtl/checkers/kuf_link_checker.sv rtl/checkers/kuf_tile_checker.sv)
ARRAY_MODEL    := dv/model/kuf_window.cpp dv/model/kuf_model.cpp

# CI runs a 10 x 4 x 12 array (distance 9 and below) and the 6 x 2 x 10
# array of the distance-5 build (distances 3 and 5); the sweep runs the full
# 18 x 8 x 34 array at every odd distance from 3 to 17, whose model build
# takes many minutes. The 4 x 1 x 6 array of a distance-3 build is the only
# one whose trees are one level deep.
ARRAY_PARAMS_small := -GROWS=10 -GSLOTS=4 -GLAYERS=12
ARRAY_PARAMS_d5    := -GROWS=6 -GSLOTS=2 -GLAYERS=10
ARRAY_PARAMS_d3    := -GROWS=4 -GSLOTS=1 -GLAYERS=6
ARRAY_PARAMS_full  :=

# Fixed seeds; each run starts the layer store from random values
ARRAY_SEEDS       := 1 2
ARRAY_SWEEP_SEEDS := 11 12
ARRAY_RUN_ARGS    := +cases=30 +max_distance=9 +max_layers=12
ARRAY_D5_ARGS     := +cases=30 +max_distance=5 +max_layers=10
ARRAY_SWEEP_ARGS  := +cases=8 +every_distance +max_distance=17 +max_layers=34

# Known issue, kept out of CI: LOAD issued straight after a decode, with no
# PEEL in between, receives parity tokens from unloaded layers. The tile
# redesign that retired ODD (and with it the copy of parity into busy) leaves
# this unchanged, so the window manager must still issue PEEL first. The
# random run stops at the checker's PEEL rule. The directed case runs on a
# copy of the checker without that rule (build variant nopeel), so the
# testbench sees the stale tokens themselves.
ARRAY_NO_PEEL_ARGS    := $(ARRAY_RUN_ARGS) +skip_peel
ARRAY_PARAMS_nopeel   := $(ARRAY_PARAMS_small)
ARRAY_NO_PEEL_CHECKER := $(ARRAY_BUILD)/nopeel_checker/kuf_array_checker.sv
ARRAY_CHECKERS_nopeel := $(ARRAY_NO_PEEL_CHECKER) $(filter-out %/kuf_array_checker.sv,$(ARRAY_CHECKERS))
array_checkers = $(or $(ARRAY_CHECKERS_$(1)),$(ARRAY_CHECKERS))

ARRAY_D3_ARGS     := +cases=30 +max_distance=3 +max_layers=6

TEST_TARGETS += test-array test-array-slices3 test-array-d5 test-array-d3

# The simulator's model of the array is built once per variant as a library,
# so a testbench change only recompiles the testbench. It is compiled at -O1
# because the generated code takes many minutes at -O2 and the runs are
# short. Lint warnings are left to the lint target. Build directory
# names are <size>_s<link slices>. The one build serves the tests and
# coverage, so it carries the coverage points and every run leaves a .dat
# file in its run folder.
.PRECIOUS: $(ARRAY_BUILD)/%/libVkuf_tile_array.a

ARRAY_VROOT := $(shell $(VERILATOR) --getenv VERILATOR_ROOT)

$(ARRAY_BUILD)/%/libVkuf_tile_array.a: $(ARRAY_RTL) $(ARRAY_CHECKERS) rtl/include/kuf_defs.vh
	@mkdir -p $(@D)
	$(VERILATOR) --cc --build -j 2 --assert $(COVERAGE_FLAGS) --public-params -Wno-REDEFMACRO -Wno-fatal \
	    --x-assign unique --x-initial unique \
	    -Irtl/include --top-module kuf_tile_array \
	    $(ARRAY_PARAMS_$(firstword $(subst _s, ,$*))) -GLINK_SLICES=$(lastword $(subst _s, ,$*)) \
	    -Mdir $(@D) -CFLAGS "-std=c++17" \
	    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	    -f rtl/kuf_tile_array.f $(call array_checkers,$(firstword $(subst _s, ,$*)))

$(ARRAY_BUILD)/nopeel_s0/libVkuf_tile_array.a: $(ARRAY_NO_PEEL_CHECKER)

# The copy must differ from the checker, or the case would stop at the rule
$(ARRAY_NO_PEEL_CHECKER): rtl/checkers/kuf_array_checker.sv
	@mkdir -p $(@D)
	sed '/^  a_peel_before_load :/,/else \$$error/d' $< > $@
	@grep -q 'a_peel_before_load' $< && ! grep -q 'a_peel_before_load' $@ || \
	    { echo "nopeel checker: the PEEL rule was not found and removed"; rm -f $@; exit 1; }

$(ARRAY_BUILD)/%/Vkuf_tile_array: $(ARRAY_BUILD)/%/libVkuf_tile_array.a $(ARRAY_MODEL) \
    dv/model/kuf_model.h dv/common/kuf_window_spec.h dv/array/tb_array.cpp
	$(CXX) $(CXXFLAGS_DV) -faligned-new -DVERILATOR=1 -DVM_COVERAGE=1 -DVM_SC=0 -DVM_TIMING=0 \
	    -DVM_TRACE=0 -DVM_TRACE_FST=0 -DVM_TRACE_VCD=0 \
	    -I$(@D) -I$(ARRAY_VROOT)/include -I$(ARRAY_VROOT)/include/vltstd -Idv/model -Idv/common \
	    -o $@ dv/array/tb_array.cpp $(ARRAY_MODEL) \
	    $(@D)/libVkuf_tile_array.a $(@D)/libverilated.a -pthread -latomic

# Each seed runs in a folder of its own (variant_seed) under the target's runs
define array_run
	@for seed in $(2); do \
	    $(COVERAGE_RUN) $(RUNS)/$@/$(1)_$$seed $(ARRAY_BUILD)/$(1)/Vkuf_tile_array +seed=$$seed $(3) \
	        +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	done
endef

.PHONY: test-array test-array-slices3 test-array-d5 test-array-d3 test-array-sweep test-array-no-peel \
    test-array-no-peel-case
test-array: $(ARRAY_BUILD)/small_s0/Vkuf_tile_array
	@rm -rf $(RUNS)/$@
	$(call array_run,small_s0,$(ARRAY_SEEDS),$(ARRAY_RUN_ARGS))
	@touch $(RUNS)/$@/.passed

test-array-slices3: $(ARRAY_BUILD)/small_s3/Vkuf_tile_array
	@rm -rf $(RUNS)/$@
	$(call array_run,small_s3,$(ARRAY_SEEDS),$(ARRAY_RUN_ARGS))
	@touch $(RUNS)/$@/.passed

test-array-d5: $(ARRAY_BUILD)/d5_s0/Vkuf_tile_array $(ARRAY_BUILD)/d5_s3/Vkuf_tile_array
	@rm -rf $(RUNS)/$@
	$(call array_run,d5_s0,$(ARRAY_SEEDS),$(ARRAY_D5_ARGS))
	$(call array_run,d5_s3,$(ARRAY_SEEDS),$(ARRAY_D5_ARGS))
	@touch $(RUNS)/$@/.passed

# Four tiles make the trees one level deep, so this is the only build whose
# access selects leave the decoder after a single register
test-array-d3: $(ARRAY_BUILD)/d3_s0/Vkuf_tile_array $(ARRAY_BUILD)/d3_s3/Vkuf_tile_array
	@rm -rf $(RUNS)/$@
	$(call array_run,d3_s0,$(ARRAY_SEEDS),$(ARRAY_D3_ARGS))
	$(call array_run,d3_s3,$(ARRAY_SEEDS),$(ARRAY_D3_ARGS))
	@touch $(RUNS)/$@/.passed

# Each seed of the sweep is a target of its own, so make -j4 runs them side by side
ARRAY_SWEEP_S0 := $(addprefix array-sweep-full_s0-,$(ARRAY_SWEEP_SEEDS))
ARRAY_SWEEP_S3 := $(addprefix array-sweep-full_s3-,$(ARRAY_SWEEP_SEEDS))

.PHONY: $(ARRAY_SWEEP_S0) $(ARRAY_SWEEP_S3)
$(ARRAY_SWEEP_S0): array-sweep-full_s0-%: $(ARRAY_BUILD)/full_s0/Vkuf_tile_array
	$(call array_run,full_s0,$*,$(ARRAY_SWEEP_ARGS))

$(ARRAY_SWEEP_S3): array-sweep-full_s3-%: $(ARRAY_BUILD)/full_s3/Vkuf_tile_array
	$(call array_run,full_s3,$*,$(ARRAY_SWEEP_ARGS))

test-array-sweep: $(ARRAY_SWEEP_S0) $(ARRAY_SWEEP_S3)
	@echo "test-array-sweep: $(words $^) runs passed"

test-array-no-peel: $(ARRAY_BUILD)/small_s0/Vkuf_tile_array
	$(call array_run,small_s0,$(ARRAY_SEEDS),$(ARRAY_NO_PEEL_ARGS))

test-array-no-peel-case: $(ARRAY_BUILD)/nopeel_s0/Vkuf_tile_array
	@rm -rf $(RUNS)/$@
	$(call array_run,nopeel_s0,$(ARRAY_SEEDS),+no_peel_case)
	@touch $(RUNS)/$@/.passed
