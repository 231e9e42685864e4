# Top-level harness around kuf_top

HARNESS_BUILD := $(BUILD)/harness
HARNESS_BIN   := $(HARNESS_BUILD)/obj/Vkuf_top_tb
HARNESS_SLICES3_BIN := $(HARNESS_BUILD)/obj_slices3/Vkuf_top_tb
HARNESS_D5_BIN := $(HARNESS_BUILD)/obj_d5/Vkuf_top_tb
HARNESS_D3_BIN := $(HARNESS_BUILD)/obj_d3/Vkuf_top_tb
HARNESS_CASES := dv/tests/cases

# Model library sources, without the mains of the model's own tests and runs
HARNESS_MODEL_SRC := dv/model/kuf_model.cpp dv/model/kuf_window.cpp
HARNESS_SRC := dv/harness/kuf_tb.cpp dv/harness/kuf_tb_main.cpp $(HARNESS_MODEL_SRC)

HARNESS_RTL_DEPS := rtl/kuf_top.f rtl/checkers.f rtl/waivers.vlt \
                    $(wildcard rtl/*/*.v rtl/*/*.sv rtl/include/*.vh)
HARNESS_C_DEPS := $(HARNESS_SRC) dv/harness/kuf_tb.h dv/model/kuf_model.h sw/kuf_regs.h

# The decode probe binds to wires of kuf_top, so the netlist build goes without it
HARNESS_PROBE := dv/harness/kuf_tb_probe.sv
HARNESS_RTL_DEPS += $(HARNESS_PROBE)

# Random initial state of every register and memory without reset. The
# generated model is large, so it is split into many files at a low
# optimisation level, and it is only generated again when the RTL changes.
# The one build serves the tests and coverage, so it carries the coverage
# points and every case leaves a .dat file in its run folder.
HARNESS_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
HARNESS_VFLAGS  = --cc --exe --output-groups 48 --assert $(COVERAGE_FLAGS) \
                  --x-assign unique --x-initial unique \
                  -Wno-fatal -Wno-lint -Wno-style -Irtl/include rtl/waivers.vlt \
                  -f rtl/kuf_top.f -f rtl/checkers.f $(HARNESS_PROBE) --top-module kuf_top \
                  -CFLAGS "-std=c++17 -I$(ROOT)/dv/model -I$(ROOT)/dv/harness -I$(ROOT)/sw" \
                  -o Vkuf_top_tb $(addprefix $(ROOT)/,$(HARNESS_SRC))

$(HARNESS_BUILD)/obj/.generated: $(HARNESS_RTL_DEPS)
	@mkdir -p $(HARNESS_BUILD)
	$(VERILATOR) $(HARNESS_VFLAGS) --Mdir $(HARNESS_BUILD)/obj
	@touch $@

$(HARNESS_BUILD)/obj_slices3/.generated: $(HARNESS_RTL_DEPS)
	@mkdir -p $(HARNESS_BUILD)
	$(VERILATOR) $(HARNESS_VFLAGS) -GLINK_SLICES=3 --Mdir $(HARNESS_BUILD)/obj_slices3
	@touch $@

# Smaller builds, with the model told the same size: distance 5 and W = 10,
# and distance 3 and W = 6, the only one whose trees are one level deep
HARNESS_D5_SIZE := MAX_DISTANCE=5 MAX_WINDOW=10
HARNESS_D3_SIZE := MAX_DISTANCE=3 MAX_WINDOW=6

.PRECIOUS: $(HARNESS_BUILD)/obj_d%/.generated

$(HARNESS_BUILD)/obj_d%/.generated: $(HARNESS_RTL_DEPS)
	@mkdir -p $(HARNESS_BUILD)
	$(VERILATOR) $(HARNESS_VFLAGS) $(addprefix -G,$(HARNESS_D$*_SIZE)) \
	  -CFLAGS "$(addprefix -DKUF_TB_,$(HARNESS_D$*_SIZE))" --Mdir $(@D)
	@touch $@

# The generated makefile does not track the harness headers, so the few
# harness objects are always compiled again.
$(HARNESS_BIN): $(HARNESS_BUILD)/obj/.generated $(HARNESS_C_DEPS)
	rm -f $(HARNESS_BUILD)/obj/kuf_*.o
	$(MAKE) -C $(HARNESS_BUILD)/obj -f Vkuf_top.mk -j $(JOBS) $(HARNESS_OPT)

$(HARNESS_SLICES3_BIN): $(HARNESS_BUILD)/obj_slices3/.generated $(HARNESS_C_DEPS)
	rm -f $(HARNESS_BUILD)/obj_slices3/kuf_*.o
	$(MAKE) -C $(HARNESS_BUILD)/obj_slices3 -f Vkuf_top.mk -j $(JOBS) $(HARNESS_OPT)

$(HARNESS_BUILD)/obj_d%/Vkuf_top_tb: $(HARNESS_BUILD)/obj_d%/.generated $(HARNESS_C_DEPS)
	rm -f $(@D)/kuf_*.o
	$(MAKE) -C $(@D) -f Vkuf_top.mk -j $(JOBS) $(HARNESS_OPT)

# Target runs: optimised build with two simulation threads. The bound
# checkers take most of its speed on the weighted array (about 150 against
# 1,300 cycles a second at distance 9 with six threads), so
# HARNESS_FAST_CHECKERS=0 leaves them out, in a folder of its own. Every CI
# case runs with them.
HARNESS_FAST_OPT ?= OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2
HARNESS_FAST_THREADS ?= 2
HARNESS_FAST_CHECKERS ?= 1
HARNESS_FAST_DIR := $(HARNESS_BUILD)/obj_fast$(if $(filter 0,$(HARNESS_FAST_CHECKERS)),_nocheck)
HARNESS_FAST_BIN := $(HARNESS_FAST_DIR)/Vkuf_top_tb
HARNESS_FAST_VFLAGS = $(filter-out $(COVERAGE_FLAGS),$(HARNESS_VFLAGS))

$(HARNESS_FAST_DIR)/.generated: $(HARNESS_RTL_DEPS)
	@mkdir -p $(HARNESS_BUILD)
	$(VERILATOR) $(if $(filter 0,$(HARNESS_FAST_CHECKERS)),$(subst -f rtl/checkers.f,,$(HARNESS_FAST_VFLAGS)),$(HARNESS_FAST_VFLAGS)) \
	  --threads $(HARNESS_FAST_THREADS) --Mdir $(HARNESS_FAST_DIR)
	@touch $@

$(HARNESS_FAST_BIN): $(HARNESS_FAST_DIR)/.generated $(HARNESS_C_DEPS)
	rm -f $(HARNESS_FAST_DIR)/kuf_*.o
	$(MAKE) -C $(HARNESS_FAST_DIR) -f Vkuf_top.mk -j $(JOBS) $(HARNESS_FAST_OPT)

.PHONY: harness-fast
harness-fast: $(HARNESS_FAST_BIN)

HARNESS_TESTS := test-top-smoke test-top-dist-small test-top-dist-large test-top-traffic \
                 test-top-reset test-top-config test-top-corners test-top-overflow \
                 test-top-review-writeback test-top-review-config test-top-review-stagger \
                 test-top-review-frames test-top-d5-dist test-top-d5-limit test-top-d3-dist

.PHONY: harness $(HARNESS_TESTS) test-top-slices3
harness: $(HARNESS_BIN)

# Each case runs in a folder of its own (case.build) under the target's runs:
# binary, build name, case names, arguments. Every case runs even after a
# failure, with a line of its own, and the target fails at the end if any did.
define harness_cases
	@rm -rf $(RUNS)/$@
	@failed=; $(foreach case,$(3),start=$$(date +%s); \
	  if $(COVERAGE_RUN) $(RUNS)/$@/$(case).$(2) $(1) $(4) \
	      +defs=$(ROOT)/rtl/include/kuf_defs.vh $(ROOT)/$(HARNESS_CASES)/$(case).txt; \
	  then echo "$@: $(case) passed in $$(( $$(date +%s) - start )) s"; \
	  else echo "$@: $(case) FAILED after $$(( $$(date +%s) - start )) s"; failed="$$failed $(case)"; fi; ) \
	  if [ -n "$$failed" ]; then echo "FAIL $@:$$failed"; exit 1; fi; \
	  touch $(RUNS)/$@/.passed
endef

# A test of the full-size build: target, case names. The three-slice build
# runs the cases of every such test.
define harness_full_test
HARNESS_FULL_CASES += $(2)
$(1): $$(HARNESS_BIN)
	$$(call harness_cases,$$(HARNESS_BIN),full,$(2))
endef

$(eval $(call harness_full_test,test-top-smoke,smoke))
$(eval $(call harness_full_test,test-top-dist-small,dist_03 dist_05 dist_07 dist_09))
$(eval $(call harness_full_test,test-top-dist-large,dist_11 dist_13 dist_15 dist_17))
$(eval $(call harness_full_test,test-top-traffic,traffic))
$(eval $(call harness_full_test,test-top-reset,reset))
$(eval $(call harness_full_test,test-top-config,config))
$(eval $(call harness_full_test,test-top-corners,corners))
$(eval $(call harness_full_test,test-top-overflow,overflow endmark))
$(eval $(call harness_full_test,test-top-review-writeback,review_writeback))
$(eval $(call harness_full_test,test-top-review-config,review_config))
$(eval $(call harness_full_test,test-top-review-stagger,review_stagger))
$(eval $(call harness_full_test,test-top-review-frames,review_frames))

# The build of distance 5 and W = 10: its own distances, and sets beyond it.
# Its 16 round slots per stream hold fewer rounds than the cases send back to
# back, so the rounds come once per default round period (575 cycles).
HARNESS_D5_SPACING := +round_spacing=575

test-top-d5-dist: $(HARNESS_D5_BIN)
	$(call harness_cases,$(HARNESS_D5_BIN),d5,dist_03 dist_05 overflow,$(HARNESS_D5_SPACING))

# Generated epoch cases (dv/tests/gen_epoch_random.py): in-place writes,
# replaced and cancelled sets, EPOCH_FULL bursts and format switches on one or
# two streams, at distances 3 and 5
EPOCH_RANDOM_CASES := $(basename $(notdir $(sort $(wildcard $(HARNESS_CASES)/epoch_random_*.txt))))
HARNESS_TESTS += test-top-d5-epoch-random
.PHONY: test-top-d5-epoch-random

test-top-d5-epoch-random: $(HARNESS_D5_BIN)
	$(call harness_cases,$(HARNESS_D5_BIN),d5,$(EPOCH_RANDOM_CASES),$(HARNESS_D5_SPACING))

test-top-d5-limit: $(HARNESS_D5_BIN)
	$(call harness_cases,$(HARNESS_D5_BIN),d5,build_limit,$(HARNESS_D5_SPACING))

# The distance-3, W = 6 build also has 16 round slots per stream, so its
# rounds come at the same spacing
test-top-d3-dist: $(HARNESS_D3_BIN)
	$(call harness_cases,$(HARNESS_D3_BIN),d3,dist_03,$(HARNESS_D5_SPACING))

# Three retiming slices per link on the corner cases, in CI
HARNESS_TESTS += test-top-slices3-corners

test-top-slices3-corners: $(HARNESS_SLICES3_BIN)
	$(call harness_cases,$(HARNESS_SLICES3_BIN),slices3,corners)

# Every case of the full-size tests with three slices and the same seeds. It
# stays outside CI because it needs a second full-size model build.
test-top-slices3: $(HARNESS_SLICES3_BIN)
	$(call harness_cases,$(HARNESS_SLICES3_BIN),slices3,$(HARNESS_FULL_CASES))

# Throughput, latency and overflow at full size. The short distance-17 run and
# the overflow cases join CI, the long runs use the optimised build and stay out.
HARNESS_TESTS += test-top-target-d17 test-top-overflow-d17 test-top-overflow-d9x4
ACCURACY_MINUTES ?= 30

.PHONY: test-top-target-d17 test-top-overflow-d17 test-top-overflow-d9x4
.PHONY: target-latency-d17 target-latency-d9x4 target-accuracy-rtl

$(eval $(call harness_full_test,test-top-target-d17,target_d17_short))
$(eval $(call harness_full_test,test-top-overflow-d17,overflow_d17))
$(eval $(call harness_full_test,test-top-overflow-d9x4,overflow_d9x4))

target-latency-d17: $(HARNESS_FAST_BIN)
	$(HARNESS_FAST_BIN) $(HARNESS_CASES)/target_d17.txt

target-latency-d9x4: $(HARNESS_FAST_BIN)
	$(HARNESS_FAST_BIN) $(HARNESS_CASES)/target_d9x4.txt

# The distance-17 run with every weight 4 and every weight 7
.PHONY: target-latency-d17-w4 target-latency-d17-w7
target-latency-d17-w4: $(HARNESS_FAST_BIN)
	$(HARNESS_FAST_BIN) $(HARNESS_CASES)/target_d17_w4.txt

target-latency-d17-w7: $(HARNESS_FAST_BIN)
	$(HARNESS_FAST_BIN) $(HARNESS_CASES)/target_d17_w7.txt

# Each distance gets ACCURACY_MINUTES of wall-clock time
target-accuracy-rtl: $(HARNESS_FAST_BIN)
	$(HARNESS_FAST_BIN) $(HARNESS_CASES)/accuracy_rtl.txt +minutes=$(ACCURACY_MINUTES)

# Shots of the weighted accuracy run, under every weight 2 and under the
# derived weights, for ACCURACY_WEIGHTS_MINUTES at each distance
ACCURACY_WEIGHTS_MINUTES ?= 40

.PHONY: target-accuracy-weights-rtl
target-accuracy-weights-rtl: $(HARNESS_FAST_BIN)
	$(HARNESS_FAST_BIN) $(HARNESS_CASES)/accuracy_weights_rtl.txt +minutes=$(ACCURACY_WEIGHTS_MINUTES)

TEST_TARGETS += $(HARNESS_TESTS)

# Lint of the distance-5 and distance-3 builds
LINT_BUILDS += kuf_top_d5 kuf_top_d3
LINT_TOP_kuf_top_d5 := kuf_top
LINT_LIST_kuf_top_d5 := kuf_top
LINT_PARAMS_kuf_top_d5 := $(addprefix -G,$(HARNESS_D5_SIZE))
LINT_TOP_kuf_top_d3 := kuf_top
LINT_LIST_kuf_top_d3 := kuf_top
LINT_PARAMS_kuf_top_d3 := $(addprefix -G,$(HARNESS_D3_SIZE))

# Write-back bound and output rate with ingest at full rate
.PHONY: test-top-writeback-full-rate
$(eval $(call harness_full_test,test-top-writeback-full-rate,writeback_full_rate))

TEST_TARGETS += test-top-writeback-full-rate

# Configuration epochs at the ports: in-place writes until EPOCH_FULL, writes
# meeting a first beat and the inside of a packet, a W change behind a held
# output, and the interface's example of a mode change while a stream drains
EPOCH_TESTS := test-top-epoch-full test-top-epoch-timing test-top-epoch-held test-top-epoch-drain
.PHONY: $(EPOCH_TESTS)
$(eval $(call harness_full_test,test-top-epoch-full,epoch_full))
$(eval $(call harness_full_test,test-top-epoch-timing,epoch_timing))
$(eval $(call harness_full_test,test-top-epoch-held,epoch_held))
$(eval $(call harness_full_test,test-top-epoch-drain,epoch_drain))

# In-place changes written while windows are in flight: soak_inplace.txt
# itself, and a shorter form of soak_streams_modes.txt, which takes about
# 78,000 cycles
.PHONY: test-top-soak-inplace test-top-streams-modes-short
$(eval $(call harness_full_test,test-top-soak-inplace,soak_inplace))
$(eval $(call harness_full_test,test-top-streams-modes-short,streams_modes_short))

HARNESS_TESTS += $(EPOCH_TESTS) test-top-soak-inplace test-top-streams-modes-short
TEST_TARGETS += $(EPOCH_TESTS) test-top-soak-inplace test-top-streams-modes-short

# Format switches between the small-code and the large-code row layouts of
# the buffer while rounds of the old layout are still owed (11 to 9, 9 on two
# streams behind a held output to 11, and 15 to 5), and switches inside one
# layout behind a held output
.PHONY: test-top-layout-switch
$(eval $(call harness_full_test,test-top-layout-switch,layout_d11_to_d9 layout_d9x2_to_d11 layout_d15_to_d5 layout_same))

HARNESS_TESTS += test-top-layout-switch
TEST_TARGETS += test-top-layout-switch

# Mixed-mode soak of the whole block. It takes several minutes, so it stays
# outside CI.
SOAK_CASES := $(basename $(notdir $(sort $(wildcard $(HARNESS_CASES)/soak_*.txt))))

.PHONY: test-top-soak
test-top-soak: $(HARNESS_BIN)
	$(call harness_cases,$(HARNESS_BIN),full,$(SOAK_CASES))

# Integer edge weights: the staging register and whole sets, unequal
# diagonals in each basis, every weight 1 and 7, boundaries and the commit
# line, and sets changed in the middle of a run. Only the diagonal case needs
# a distance above 5 and the full-size build, the others run on the
# distance-5 build.
WEIGHTS_TESTS := test-top-weights-diagonal test-top-weights-boundary test-top-weights-staging \
                 test-top-weights-extremes test-top-weights-epoch
.PHONY: $(WEIGHTS_TESTS)
$(eval $(call harness_full_test,test-top-weights-diagonal,weights_diagonal))

test-top-weights-boundary: $(HARNESS_D5_BIN)
	$(call harness_cases,$(HARNESS_D5_BIN),d5,weights_boundary,$(HARNESS_D5_SPACING))

test-top-weights-staging: $(HARNESS_D5_BIN)
	$(call harness_cases,$(HARNESS_D5_BIN),d5,weights_staging,$(HARNESS_D5_SPACING))

test-top-weights-extremes: $(HARNESS_D5_BIN)
	$(call harness_cases,$(HARNESS_D5_BIN),d5,weights_extremes,$(HARNESS_D5_SPACING))

test-top-weights-epoch: $(HARNESS_D5_BIN)
	$(call harness_cases,$(HARNESS_D5_BIN),d5,weights_epoch,$(HARNESS_D5_SPACING))

# Generated cases (dv/tests/gen_weights_random.py), one per distance: 3 and 5
# on the distance-5 build, 7 to 17 on the full-size build with few rounds
WEIGHTS_RANDOM_CASES := $(basename $(notdir $(sort $(wildcard $(HARNESS_CASES)/weights_random_*.txt))))
WEIGHTS_RANDOM_SMALL := $(filter weights_random_03 weights_random_05,$(WEIGHTS_RANDOM_CASES))
WEIGHTS_RANDOM_LARGE := $(filter-out $(WEIGHTS_RANDOM_SMALL),$(WEIGHTS_RANDOM_CASES))
WEIGHTS_RANDOM_TESTS := test-top-d5-weights-random test-top-weights-random-large
.PHONY: $(WEIGHTS_RANDOM_TESTS) test-top-weights-random

test-top-d5-weights-random: $(HARNESS_D5_BIN)
	$(call harness_cases,$(HARNESS_D5_BIN),d5,$(WEIGHTS_RANDOM_SMALL),$(HARNESS_D5_SPACING))

$(eval $(call harness_full_test,test-top-weights-random-large,$(WEIGHTS_RANDOM_LARGE)))

test-top-weights-random: $(WEIGHTS_RANDOM_TESTS)

HARNESS_TESTS += $(WEIGHTS_TESTS) $(WEIGHTS_RANDOM_TESTS)
TEST_TARGETS += $(WEIGHTS_TESTS) $(WEIGHTS_RANDOM_TESTS)

# More weighted cases on the small builds: one class at weight 1 and the
# others at 7 on clusters at both boundaries and across the commit line,
# every weight 1 and 7 with erasure, and CONFIG and WEIGHTS in every order
# around packets and first beats, and weights-only sets behind a held output
# until EPOCH_FULL and overflow. The generated mixed cases change weights
# and basis inside runs at every write timing the harness offers, on one
# stream and on two, and the distance-3 build, whose trees are one level
# deep, gets one of its own.
WEIGHTS_MORE_TESTS := test-top-weights-boundary-extremes test-top-weights-extremes-erasure \
                      test-top-weights-write-order test-top-weights-overflow \
                      test-top-d5-weights-mixed test-top-d3-weights
.PHONY: $(WEIGHTS_MORE_TESTS)

test-top-weights-boundary-extremes: $(HARNESS_D5_BIN)
	$(call harness_cases,$(HARNESS_D5_BIN),d5,weights_boundary_extremes,$(HARNESS_D5_SPACING))

test-top-weights-extremes-erasure: $(HARNESS_D5_BIN)
	$(call harness_cases,$(HARNESS_D5_BIN),d5,weights_extremes_erasure,$(HARNESS_D5_SPACING))

test-top-weights-write-order: $(HARNESS_D5_BIN)
	$(call harness_cases,$(HARNESS_D5_BIN),d5,weights_write_order,$(HARNESS_D5_SPACING))

test-top-weights-overflow: $(HARNESS_D5_BIN)
	$(call harness_cases,$(HARNESS_D5_BIN),d5,weights_overflow,$(HARNESS_D5_SPACING))

test-top-d5-weights-mixed: $(HARNESS_D5_BIN)
	$(call harness_cases,$(HARNESS_D5_BIN),d5,weights_mixed_03 weights_mixed_05 weights_streams_03 \
	  weights_streams_05,$(HARNESS_D5_SPACING))

test-top-d3-weights: $(HARNESS_D3_BIN)
	$(call harness_cases,$(HARNESS_D3_BIN),d3,weights_d3_03,$(HARNESS_D5_SPACING))

HARNESS_TESTS += $(WEIGHTS_MORE_TESTS)
TEST_TARGETS += $(WEIGHTS_MORE_TESTS)

# Register writes at every cycle offset from four before a packet's first
# beat to four after its TLAST beat (dv/tests/gen_weights_offset.py): WEIGHTS
# with CONFIG behind it, a lone CONFIG, a CONFIG equal to the newest epoch, a
# refused write, and a CONFIG around a format switch whose first beat waits.
# The distance-3 build runs the same sweeps at its own distance.
WEIGHTS_OFFSET_KINDS := pair config same bad stall
WEIGHTS_OFFSET_TESTS := test-top-weights-offset test-top-d3-weights-offset
.PHONY: $(WEIGHTS_OFFSET_TESTS)

test-top-weights-offset: $(HARNESS_D5_BIN)
	$(call harness_cases,$(HARNESS_D5_BIN),d5,$(WEIGHTS_OFFSET_KINDS:%=weights_offset_%),$(HARNESS_D5_SPACING))

test-top-d3-weights-offset: $(HARNESS_D3_BIN)
	$(call harness_cases,$(HARNESS_D3_BIN),d3,$(WEIGHTS_OFFSET_KINDS:%=weights_offset_%_03),$(HARNESS_D5_SPACING))

HARNESS_TESTS += $(WEIGHTS_OFFSET_TESTS)
TEST_TARGETS += $(WEIGHTS_OFFSET_TESTS)

# One-cycle resets: while the peeling engine reads the array, while tiles
# exchange MERGE messages (distance-3 build), and right after a ROUND_PERIOD
# write (distance-5 build). Then time edges at the first and newest layers
# and erased edges under weights at distance 3, and CONFIG and WEIGHTS writes
# at the first beat of a format switch at distance 5.
REVIEW_SMALL_TESTS := test-top-d3-reset-short test-top-d5-reset-timer test-top-d3-review-tile \
                      test-top-d5-review-switch
.PHONY: $(REVIEW_SMALL_TESTS)

test-top-d3-reset-short: $(HARNESS_D3_BIN)
	$(call harness_cases,$(HARNESS_D3_BIN),d3,review_tile_reset_response review_tile_reset_link,$(HARNESS_D5_SPACING))

test-top-d5-reset-timer: $(HARNESS_D5_BIN)
	$(call harness_cases,$(HARNESS_D5_BIN),d5,review_ctl_reset_timer,$(HARNESS_D5_SPACING))

test-top-d3-review-tile: $(HARNESS_D3_BIN)
	$(call harness_cases,$(HARNESS_D3_BIN),d3,review_tile_time review_tile_erasure,$(HARNESS_D5_SPACING))

test-top-d5-review-switch: $(HARNESS_D5_BIN)
	$(call harness_cases,$(HARNESS_D5_BIN),d5,review_ctl_switch_write,$(HARNESS_D5_SPACING))

HARNESS_TESTS += $(REVIEW_SMALL_TESTS)
TEST_TARGETS += $(REVIEW_SMALL_TESTS)

# Drops at the ports: CONFIG writes that need an epoch entry in the TLAST
# cycle of a packet dropped for framing or a round dropped for overflow and
# in the cycle after it, and STATUS.BUSY read around packets dropped for
# framing. The cases take the distance and window of the build, so both
# small builds run them.
DROP_CASES := epoch_drop_framing epoch_drop_overflow busy_dropped
DROP_TESTS := test-top-d5-drops test-top-d3-drops
.PHONY: $(DROP_TESTS)

test-top-d5-drops: $(HARNESS_D5_BIN)
	$(call harness_cases,$(HARNESS_D5_BIN),d5,$(DROP_CASES),$(HARNESS_D5_SPACING))

test-top-d3-drops: $(HARNESS_D3_BIN)
	$(call harness_cases,$(HARNESS_D3_BIN),d3,$(DROP_CASES),$(HARNESS_D5_SPACING))

HARNESS_TESTS += $(DROP_TESTS)
TEST_TARGETS += $(DROP_TESTS)

# A fixed number of the weighted run's shots at d = 5 on the distance-5
# build, then the model run on the same shots with the seed, error rates and
# shot count that the harness printed. The target fails when a record
# differs, a shot did not run, a run basis missed its residual check, or a
# failure count differs from the model run's. The harness counts the failures
# of its own model. Every record of each run matched that model's, so the
# block's frame is the model's and the block fails the same shots. The model
# run's exit status only tells whether its intervals are apart, which a few
# thousand shots cannot show, so only a crash of it fails the target.
ACCURACY_D5_CASE ?= $(HARNESS_CASES)/accuracy_weights_rtl_d5.txt

# The model's makefile is read after this one, so its folder is named here
ACCURACY_D5_MODEL := $(BUILD)/model/kuf_model_run

# The harness run of an accuracy case on the distance-5 build: case file
define accuracy_d5_run
	@rm -rf $(RUNS)/$@
	@start=$$(date +%s); \
	if ! $(COVERAGE_RUN) $(RUNS)/$@/run.d5 $(HARNESS_D5_BIN) \
	    +defs=$(ROOT)/rtl/include/kuf_defs.vh $(abspath $(1)); then \
	  echo "FAIL $@: the harness run failed"; exit 1; fi; \
	echo "$@: harness run took $$(( $$(date +%s) - start )) s"
endef

# Shell lines that set shots from the harness log (log) of an accuracy step
# (weighted or correlated) and fail the target when a shot did not run under
# both settings or a residual check was missed
define accuracy_d5_shots
	set -- $$(sed -n 's/^  $(1) accuracy shots at d [0-9]*: \([0-9]*\) of \([0-9]*\) ran on the RTL under each of \([0-9]*\) settings, .*/\1 \2 \3/p' $$log); \
	if [ $$# -ne 3 ] || [ "$$1" != "$$2" ] || [ "$$3" != 2 ]; then \
	  echo "FAIL $@: not every shot ran under both settings"; exit 1; fi; \
	shots=$$1; \
	set -- $$(sed -n 's/^  [0-9]* records and \([0-9]*\) windows checked, \([0-9]*\) residual checks of a run and basis passed (\([0-9]*\) run bases.*/\1 \2 \3/p' $$log); \
	if [ $$# -ne 3 ]; then echo "FAIL $@: no totals line in $$log"; exit 1; fi; \
	if [ "$$2" != $$(( 4 * shots )) ] || [ "$$3" != 0 ]; then \
	  echo "FAIL $@: $$2 residual checks and $$3 skipped, expected $$(( 4 * shots )) and 0"; exit 1; fi
endef

# The distance-5 half of target-accuracy-rtl. Its shots follow each other
# without spacing, more rounds than the distance-5 build holds, so it runs on
# the full-size build like the whole target.
.PHONY: target-accuracy-rtl-d5
target-accuracy-rtl-d5: $(HARNESS_FAST_BIN)
	$(HARNESS_FAST_BIN) $(HARNESS_CASES)/accuracy_rtl_d5.txt +minutes=$(ACCURACY_MINUTES)

.PHONY: target-accuracy-weights-rtl-d5
target-accuracy-weights-rtl-d5: $(HARNESS_D5_BIN) $(ACCURACY_D5_MODEL)
	$(call accuracy_d5_run,$(ACCURACY_D5_CASE))
	@log=$(RUNS)/$@/run.d5/run.log; \
	set -- $$(sed -n 's/^  weighted accuracy shots at d \([0-9]*\): data errors \([0-9]*\) ppm, measurement errors \([0-9]*\) ppm, seed \([0-9]*\), blocks of \([0-9]*\),.*/\1 \2 \3 \4 \5/p' $$log); \
	if [ $$# -ne 5 ]; then echo "FAIL $@: no settings line in $$log"; exit 1; fi; \
	distance=$$1 data=$$2 measurement=$$3 seed=$$4 block=$$5; \
	if [ "$$block" != 500 ]; then echo "FAIL $@: blocks of $$block, the model run's are 500"; exit 1; fi; \
	$(call accuracy_d5_shots,weighted); \
	status=0; \
	$(ACCURACY_D5_MODEL) weights --distance $$distance --shots $$shots --data-ppm $$data \
	  --measurement-ppm $$measurement --seed $$seed --min-failures 0 --threads 1 \
	  > $(RUNS)/$@/model.log || status=$$?; \
	cat $(RUNS)/$@/model.log; \
	if [ $$status -gt 1 ]; then echo "FAIL $@: the model run ended with status $$status"; exit 1; fi; \
	awk -v shots=$$shots ' \
	  FNR == NR && /^    weights 0x[0-9a-f]*: model failures/ { \
	    word = $$2; sub(":", "", word); gsub(",", ""); harness[word] = $$6 " " $$8 " " $$10; harness_lines++; next } \
	  FNR == NR && /^    shots failing under every setting:/ { harness_both = $$6; next } \
	  FNR == NR { next } \
	  /^weights: unweighted/ { gsub(",", ""); name["unweighted"] = $$3; name["weighted"] = $$5; next } \
	  /^(unweighted|weighted) +[0-9]/ { model[name[$$1]] = $$2 " " $$3 " " $$4; models++; next } \
	  /^paired shots:/ { model_both = $$3; gsub(",", ""); model_shots = $$13; next } \
	  END { \
	    bad = model_shots != shots || models != 2 || harness_lines != 2; \
	    for (word in model) { \
	      printf "weights %s: failures X, Z, either: harness %s, model run %s\n", word, harness[word], model[word]; \
	      if (!(word in harness) || harness[word] != model[word]) bad = 1 } \
	    printf "shots failing under both: harness %s, model run %s\n", harness_both, model_both; \
	    if (harness_both == "" || harness_both != model_both) bad = 1; \
	    exit bad }' $$log $(RUNS)/$@/model.log || { echo "FAIL $@: the failure counts differ from the model run or could not be read"; exit 1; }; \
	echo "$@: $$shots shots under each setting, records and failure counts equal to the model run"
	@touch $(RUNS)/$@/.passed

# Correlated decoding (CORR 1, basis both). The directed cases run on the
# small builds: Y errors placed in a commit layer, in the buffer region and
# across the commit line, one-cycle resets around the Z LOAD, marks with
# erasure and weights, CORR and BASIS changed under the epoch rule on two
# streams, and the output held until overflow. The review cases put a Y on
# every boundary qubit, a buffer-region Y beside a boundary cluster and
# without it, and a Z and an X on the two qubits of each boundary pair.
# Four streams at distance 9 need the full-size build.
CORR_TESTS := test-top-d3-corr test-top-d3-corr-review test-top-d5-corr test-top-d5-corr-review \
              test-top-d9x4-corr
.PHONY: $(CORR_TESTS)

test-top-d3-corr: $(HARNESS_D3_BIN)
	$(call harness_cases,$(HARNESS_D3_BIN),d3,corr_d3_regions corr_d3_reset,$(HARNESS_D5_SPACING))

test-top-d3-corr-review: $(HARNESS_D3_BIN)
	$(call harness_cases,$(HARNESS_D3_BIN),d3,corr_d3_review corr_d3_boundary,$(HARNESS_D5_SPACING))

test-top-d5-corr: $(HARNESS_D5_BIN)
	$(call harness_cases,$(HARNESS_D5_BIN),d5,corr_d5_regions corr_d5_marks corr_d5_epoch \
	  corr_d5_overflow,$(HARNESS_D5_SPACING))

test-top-d5-corr-review: $(HARNESS_D5_BIN)
	$(call harness_cases,$(HARNESS_D5_BIN),d5,corr_d5_review corr_d5_boundary,$(HARNESS_D5_SPACING))

$(eval $(call harness_full_test,test-top-d9x4-corr,corr_d9x4))

# Generated cases (dv/tests/gen_corr_random.py): seeds 1 to 5 on one stream
# and seed 6 on two streams at distances 3 and 5 on the distance-5 build,
# seed 1 at 7 to 17 on the full-size build
CORR_RANDOM_SETS := corr_random corr_random_s2 corr_random_s3 corr_random_s4 corr_random_s5 \
                    corr_random_streams
CORR_RANDOM_SMALL := $(foreach set,$(CORR_RANDOM_SETS),$(set)_03 $(set)_05)
CORR_RANDOM_LARGE := $(foreach d,07 09 11 13 15 17,corr_random_$(d))
CORR_RANDOM_TESTS := test-top-d5-corr-random test-top-full-corr-random
.PHONY: $(CORR_RANDOM_TESTS)

test-top-d5-corr-random: $(HARNESS_D5_BIN)
	$(call harness_cases,$(HARNESS_D5_BIN),d5,$(CORR_RANDOM_SMALL),$(HARNESS_D5_SPACING))

$(eval $(call harness_full_test,test-top-full-corr-random,$(CORR_RANDOM_LARGE)))

HARNESS_TESTS += $(CORR_TESTS) $(CORR_RANDOM_TESTS)
TEST_TARGETS += $(CORR_TESTS) $(CORR_RANDOM_TESTS)

# The longer generated run outside CI: for each of CORR_LONG_SEEDS, twice
# the segments and longer runs at every distance on one stream and at 3 to 9
# on two, written into the build folder by the generator and run on the same
# builds as the CI set
CORR_LONG_SEEDS ?= 11 12 13 14
CORR_LONG_DIR := $(HARNESS_BUILD)/corr_random_long

.PHONY: test-top-corr-random-long
test-top-corr-random-long: $(HARNESS_D5_BIN) $(HARNESS_BIN)
	@rm -rf $(RUNS)/$@ $(CORR_LONG_DIR)
	@mkdir -p $(CORR_LONG_DIR)
	@for seed in $(CORR_LONG_SEEDS); do \
	  python3 dv/tests/gen_corr_random.py --seed $$seed --long --prefix corr_long_s$$seed \
	    --out $(CORR_LONG_DIR) > /dev/null || exit 1; \
	  python3 dv/tests/gen_corr_random.py --seed $$seed --long --streams 2 --distances 3,5,7,9 \
	    --prefix corr_long_streams_s$$seed --out $(CORR_LONG_DIR) > /dev/null || exit 1; done
	@failed=; for file in $$(ls $(CORR_LONG_DIR)/*.txt | sort); do \
	  name=$$(basename $$file .txt); \
	  case $$name in *_03|*_05) bin=$(HARNESS_D5_BIN); build=d5; extra="$(HARNESS_D5_SPACING)";; \
	    *) bin=$(HARNESS_BIN); build=full; extra=;; esac; \
	  start=$$(date +%s); \
	  if $(COVERAGE_RUN) $(RUNS)/$@/$$name.$$build $$bin $$extra \
	      +defs=$(ROOT)/rtl/include/kuf_defs.vh $$file; \
	  then echo "$@: $$name passed in $$(( $$(date +%s) - start )) s"; \
	  else echo "$@: $$name FAILED after $$(( $$(date +%s) - start )) s"; failed="$$failed $$name"; fi; \
	done; \
	if [ -n "$$failed" ]; then echo "FAIL $@:$$failed"; exit 1; fi; \
	touch $(RUNS)/$@/.passed

# Latency with CORR 1 on the optimised build: one stream at distance 17 and
# four at distance 9, data errors split evenly into X, Y and Z
.PHONY: target-latency-d17-corr target-latency-d9x4-corr
target-latency-d17-corr: $(HARNESS_FAST_BIN)
	$(HARNESS_FAST_BIN) $(HARNESS_CASES)/target_d17_corr.txt

target-latency-d9x4-corr: $(HARNESS_FAST_BIN)
	$(HARNESS_FAST_BIN) $(HARNESS_CASES)/target_d9x4_corr.txt

# A fixed number of the correlated accuracy run's depolarizing shots at
# d = 5 on the distance-5 build, each chunk under CORR 0 and CORR 1, then the
# model run (kuf_model_run corr) on the same shots with the seed, error rates
# and shot count that the harness printed. As for the weighted shots, every
# record of the harness run matched the harness's own model, so the failure
# counts of that model are the block's, and the target fails when they
# differ from the model run's under either setting, when a shot did not run
# or when a residual check was missed. Only a crash of the model run fails
# the target, since its exit status tells whether the intervals are apart.
ACCURACY_CORR_D5_CASE ?= $(HARNESS_CASES)/accuracy_corr_rtl_d5.txt

.PHONY: target-accuracy-corr-rtl-d5
target-accuracy-corr-rtl-d5: $(HARNESS_D5_BIN) $(ACCURACY_D5_MODEL)
	$(call accuracy_d5_run,$(ACCURACY_CORR_D5_CASE))
	@log=$(RUNS)/$@/run.d5/run.log; \
	set -- $$(sed -n 's/^  correlated accuracy shots at d \([0-9]*\): \([a-z]*\) data errors \([0-9]*\) ppm, measurement errors \([0-9]*\) ppm, seed \([0-9]*\), blocks of \([0-9]*\),.*/\1 \2 \3 \4 \5 \6/p' $$log); \
	if [ $$# -ne 6 ]; then echo "FAIL $@: no settings line in $$log"; exit 1; fi; \
	distance=$$1 noise=$$2 data=$$3 measurement=$$4 seed=$$5 block=$$6; \
	if [ "$$block" != 500 ]; then echo "FAIL $@: blocks of $$block, the model run's are 500"; exit 1; fi; \
	$(call accuracy_d5_shots,correlated); \
	status=0; \
	$(ACCURACY_D5_MODEL) corr --distance $$distance --shots $$shots --noise $$noise \
	  --data-ppm $$data --measurement-ppm $$measurement --seed $$seed --min-failures 0 \
	  --target 0 --threads 1 > $(RUNS)/$@/model.log || status=$$?; \
	cat $(RUNS)/$@/model.log; \
	if [ $$status -gt 1 ]; then echo "FAIL $@: the model run ended with status $$status"; exit 1; fi; \
	awk -v shots=$$shots ' \
	  FNR == NR && /^    correlation (off|on): model failures/ { \
	    name = $$2; sub(":", "", name); gsub(",", ""); harness[name] = $$6 " " $$8 " " $$10; harness_lines++; next } \
	  FNR == NR && /^    shots failing under every setting:/ { harness_both = $$6; next } \
	  FNR == NR { next } \
	  /^correlation (off|on) +[0-9]/ { model[$$2] = $$3 " " $$4 " " $$5; models++; next } \
	  /^paired shots:/ { model_both = $$3; gsub(",", ""); for (i = 1; i < NF; i++) if ($$(i + 1) == "shots") model_shots = $$i; next } \
	  END { \
	    bad = model_shots != shots || models != 2 || harness_lines != 2; \
	    for (name in model) { \
	      printf "correlation %s: failures X, Z, either: harness %s, model run %s\n", name, harness[name], model[name]; \
	      if (!(name in harness) || harness[name] != model[name]) bad = 1 } \
	    printf "shots failing under both: harness %s, model run %s\n", harness_both, model_both; \
	    if (harness_both == "" || harness_both != model_both) bad = 1; \
	    exit bad }' $$log $(RUNS)/$@/model.log || { echo "FAIL $@: the failure counts differ from the model run or could not be read"; exit 1; }; \
	echo "$@: $$shots shots under each setting, records and failure counts equal to the model run"
	@touch $(RUNS)/$@/.passed

# Leakage flags (LEAK 1). The directed cases run on the small builds: data
# and measure-qubit flags placed in every region of a window, beside erasure,
# code capacity, correlation and weights 1 and 7, one-cycle resets, rounds
# dropped for framing and overflow between flagged rounds, and LEAK switched
# between runs on two streams. The review cases at distances 9 and 17 and
# four streams at distance 9 need the full-size build.
LEAK_TESTS := test-top-d3-leak test-top-d5-leak test-top-d5-leak-review test-top-full-leak-review \
              test-top-d9x4-leak
.PHONY: $(LEAK_TESTS)

test-top-d3-leak: $(HARNESS_D3_BIN)
	$(call harness_cases,$(HARNESS_D3_BIN),d3,leak_d3_regions leak_d3_modes leak_drops,$(HARNESS_D5_SPACING))

test-top-d5-leak: $(HARNESS_D5_BIN)
	$(call harness_cases,$(HARNESS_D5_BIN),d5,leak_d5_regions leak_d5_epoch leak_drops,$(HARNESS_D5_SPACING))

test-top-d5-leak-review: $(HARNESS_D5_BIN)
	$(call harness_cases,$(HARNESS_D5_BIN),d5,leak_d5_review,$(HARNESS_D5_SPACING))

$(eval $(call harness_full_test,test-top-full-leak-review,leak_review_large))
$(eval $(call harness_full_test,test-top-d9x4-leak,leak_d9x4))

# Generated cases (dv/tests/gen_leak_random.py): seed 1 at every distance,
# 3 and 5 on the distance-5 build and 7 to 17 on the full-size build, seed 2
# on two streams at 3 and 5, and seed 3 at distance 3 on the distance-3 build
LEAK_RANDOM_SMALL := leak_random_03 leak_random_05 leak_random_streams_03 leak_random_streams_05
LEAK_RANDOM_LARGE := $(foreach d,07 09 11 13 15 17,leak_random_$(d))
LEAK_RANDOM_TESTS := test-top-d5-leak-random test-top-d3-leak-random test-top-full-leak-random
.PHONY: $(LEAK_RANDOM_TESTS)

test-top-d5-leak-random: $(HARNESS_D5_BIN)
	$(call harness_cases,$(HARNESS_D5_BIN),d5,$(LEAK_RANDOM_SMALL),$(HARNESS_D5_SPACING))

test-top-d3-leak-random: $(HARNESS_D3_BIN)
	$(call harness_cases,$(HARNESS_D3_BIN),d3,leak_random_d3build_03,$(HARNESS_D5_SPACING))

$(eval $(call harness_full_test,test-top-full-leak-random,$(LEAK_RANDOM_LARGE)))

HARNESS_TESTS += $(LEAK_TESTS) $(LEAK_RANDOM_TESTS)
TEST_TARGETS += $(LEAK_TESTS) $(LEAK_RANDOM_TESTS)

# Latency with LEAK 1 and erasure off on the optimised build: one stream at
# distance 17 with CORR 0 and with CORR 1, and four streams at distance 9
.PHONY: target-latency-d17-leak target-latency-d17-leak-corr target-latency-d9x4-leak
target-latency-d17-leak: $(HARNESS_FAST_BIN)
	$(HARNESS_FAST_BIN) $(HARNESS_CASES)/target_d17_leak.txt

target-latency-d17-leak-corr: $(HARNESS_FAST_BIN)
	$(HARNESS_FAST_BIN) $(HARNESS_CASES)/target_d17_leak_corr.txt

target-latency-d9x4-leak: $(HARNESS_FAST_BIN)
	$(HARNESS_FAST_BIN) $(HARNESS_CASES)/target_d9x4_leak.txt

# The same conditions in four parts of 5,000 rounds a stream, each from reset
# with a seed of its own, for a machine that cannot give the whole run its
# hours. The parts can also be run side by side from the same binary.
D9X4_LEAK_PARTS ?= 1 2 3 4

.PHONY: target-latency-d9x4-leak-parts
target-latency-d9x4-leak-parts: $(HARNESS_FAST_BIN)
	status=0; \
	for part in $(D9X4_LEAK_PARTS); do \
	  $(HARNESS_FAST_BIN) $(HARNESS_CASES)/target_d9x4_leak_part$$part.txt || status=1; \
	done; \
	exit $$status

# A fixed number of the leakage accuracy run's shots at d = 5 on the
# distance-5 build, each chunk under LEAK 0 and LEAK 1 on the same physical
# errors, then the model run (kuf_model_run leak) on the same shots with its
# export. Every record of the harness run matched the harness's own model,
# so that model's failure counts are the block's. The target fails when they
# differ from the failures summed over the export's shots under either
# setting, when a shot did not run or when a residual check was missed.
ACCURACY_LEAK_D5_CASE ?= $(HARNESS_CASES)/accuracy_leak_rtl_d5.txt

.PHONY: target-accuracy-leak-rtl-d5
target-accuracy-leak-rtl-d5: $(HARNESS_D5_BIN) $(ACCURACY_D5_MODEL)
	$(call accuracy_d5_run,$(ACCURACY_LEAK_D5_CASE))
	@log=$(RUNS)/$@/run.d5/run.log; \
	set -- $$(sed -n 's/^  leakage accuracy shots at d \([0-9]*\): p \([0-9.]*\), p_L \([0-9.]*\), seed \([0-9]*\), blocks of \([0-9]*\),.*/\1 \2 \3 \4 \5/p' $$log); \
	if [ $$# -ne 5 ]; then echo "FAIL $@: no settings line in $$log"; exit 1; fi; \
	distance=$$1 p=$$2 leak=$$3 seed=$$4 block=$$5; \
	if [ "$$block" != 500 ]; then echo "FAIL $@: blocks of $$block, the model run's are 500"; exit 1; fi; \
	$(call accuracy_d5_shots,leakage); \
	status=0; \
	$(ACCURACY_D5_MODEL) leak --distance $$distance --shots $$shots --p $$p --leak $$leak \
	  --seed $$seed --min-failures 0 --target 0 --threads 1 \
	  --export $(RUNS)/$@/model_shots.txt > $(RUNS)/$@/model.log || status=$$?; \
	cat $(RUNS)/$@/model.log; \
	if [ $$status -gt 1 ]; then echo "FAIL $@: the model run ended with status $$status"; exit 1; fi; \
	awk -v shots=$$shots ' \
	  FNR == NR && /^    LEAK (off|on): model failures/ { \
	    name = $$2; sub(":", "", name); gsub(",", ""); harness[name] = $$6 " " $$8 " " $$10; harness_lines++; next } \
	  FNR == NR && /^    shots failing under every setting:/ { harness_both = $$6; next } \
	  FNR == NR { next } \
	  /^shot / { exported++; next } \
	  /^failed / { \
	    for (m = 0; m < 2; m++) { value = $$(m + 2); x[m] += value % 2; z[m] += int(value / 2) % 2; either[m] += value > 0 } \
	    both += $$2 > 0 && $$3 > 0; next } \
	  END { \
	    model["off"] = x[0] " " z[0] " " either[0]; model["on"] = x[1] " " z[1] " " either[1]; \
	    bad = exported != shots || harness_lines != 2; \
	    for (name in model) { \
	      printf "LEAK %s: failures X, Z, either: harness %s, model export %s\n", name, harness[name], model[name]; \
	      if (!(name in harness) || harness[name] != model[name]) bad = 1 } \
	    printf "shots failing under both: harness %s, model export %d; %d shots exported\n", harness_both, both, exported; \
	    if (harness_both == "" || harness_both != both) bad = 1; \
	    exit bad }' $$log $(RUNS)/$@/model_shots.txt || { echo "FAIL $@: the failure counts differ from the model export or could not be read"; exit 1; }; \
	echo "$@: $$shots shots under each setting, records and failure counts equal to the model export"
	@touch $(RUNS)/$@/.passed
