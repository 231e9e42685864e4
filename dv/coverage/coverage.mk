# Line and branch coverage of the shipped RTL over the unit, array and top-level tests

# The top-level harness and the array testbench are built once, with the
# simulator's coverage flags, and their test targets run each binary in a
# folder of its own under runs/, where it leaves its log and .dat file and,
# once every run of the target has passed, a .passed stamp. The coverage
# target reruns such a test only when its stamp is missing or older than the
# binaries, so after make test it merges the runs that make test made.
#
# The small unit testbenches are also built a second time with coverage in
# their own folder, because the mutant runner compiles the plain unit builds
# once per mutant.
RUNS           := $(BUILD)/runs
COVERAGE_FLAGS := --coverage-line --coverage-user
COVERAGE_RUN   := $(ROOT)/dv/coverage/run.sh
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_JOBS  ?= $(JOBS)
COVERAGE_MIN   := 90
COVERAGE_MAKE   = $(MAKE) --no-print-directory BUILD=$(COVERAGE_BUILD) JOBS=$(JOBS) \
    VERILATOR="$(VERILATOR) $(COVERAGE_FLAGS)" CXXFLAGS_DV="-O1 -std=c++17" \
    OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
COVERAGE_RAND   = +verilator+rand+reset+2 +verilator+seed+

# Top-level and array tests whose own runs are merged
COVERAGE_HARNESS := $(HARNESS_TESTS) test-top-writeback-full-rate coverage-top-extra
COVERAGE_ARRAY   := test-array test-array-slices3 test-array-d5 test-array-d3
COVERAGE_TESTS   := $(COVERAGE_ARRAY) $(COVERAGE_HARNESS)
COVERAGE_BINS    := $(HARNESS_BIN) $(HARNESS_SLICES3_BIN) $(HARNESS_D5_BIN) $(HARNESS_D3_BIN) \
    $(foreach build,small_s0 small_s3 d5_s0 d5_s3 d3_s0 d3_s3,$(ARRAY_BUILD)/$(build)/Vkuf_tile_array)

$(COVERAGE_HARNESS:%=$(RUNS)/%/.passed): $(filter $(HARNESS_BUILD)/%,$(COVERAGE_BINS)) \
    $(wildcard $(HARNESS_CASES)/*.txt) dv/harness/unit.mk $(COVERAGE_RUN)
$(COVERAGE_ARRAY:%=$(RUNS)/%/.passed): $(filter $(ARRAY_BUILD)/%,$(COVERAGE_BINS)) dv/array/unit.mk $(COVERAGE_RUN)
$(RUNS)/%/.passed:
	$(MAKE) --no-print-directory $*

# Binaries of each unit test, built again with coverage here and once per row by the mutant runner
UNIT_BINS_test-tile = $(TILE_BUILD)/slices0/Vtile_grid_tb $(TILE_BUILD)/slices3/Vtile_grid_tb
UNIT_BINS_test-wm = $(foreach variant,$(WM_VARIANTS),$(WM_BUILD)/$(variant)/Vkuf_window_manager)
UNIT_BINS_test-peel = $(foreach variant,$(PEEL_VARIANTS),$(PEEL_BUILD)/$(variant)/Vkuf_peel)
UNIT_BINS_test-commit = $(COMMIT_BUILD)/Vkuf_commit_tb
UNIT_BINS_test-csr = $(CSR_BUILD)/Vkuf_csr
UNIT_BINS_test-ingest = $(INGEST_BUILD)/Vkuf_ingest_path $(INGEST_BUILD)/model/Vkuf_ram_tb $(INGEST_BUILD)/macro/Vkuf_ram_tb
UNIT_BINS_test-array = $(ARRAY_BUILD)/small_s0/Vkuf_tile_array
UNIT_BINS_test-array-smoke = $(foreach variant,$(ARRAY_SMOKE_VARIANTS),$(ARRAY_SMOKE_BUILD)/$(variant)/Vkuf_tile_array)

# Unit runs, each in a folder of its own: folder, binary, arguments; and
# seeded runs: folder, binary, seeds, further arguments
coverage_run = $(COVERAGE_RUN) $(RUNS)/$@/$(1) $(patsubst $(BUILD)/%,$(COVERAGE_BUILD)/%,$(2)) $(3) &&
coverage_seeds = $(foreach seed,$(3),$(call coverage_run,$(1)_$(seed),$(2),+seed=$(seed) $(4) $(COVERAGE_RAND)$(seed)))

COVERAGE_UNIT_tile = $(foreach slices,0 3,\
    $(call coverage_run,tile_slices$(slices),$(TILE_BUILD)/slices$(slices)/Vtile_grid_tb,--seeds=$(TILE_SEEDS)))
COVERAGE_UNIT_wm = $(foreach variant,$(WM_VARIANTS),\
    $(call coverage_run,wm_$(variant),$(WM_BUILD)/$(variant)/Vkuf_window_manager,$(WM_RUN_$(variant)) $(COVERAGE_RAND)7))
COVERAGE_UNIT_peel = $(foreach variant,$(PEEL_VARIANTS),\
    $(call coverage_seeds,peel_$(variant),$(PEEL_BUILD)/$(variant)/Vkuf_peel,$(PEEL_SEEDS_$(variant))))
COVERAGE_UNIT_commit = $(call coverage_seeds,commit,$(COMMIT_BUILD)/Vkuf_commit_tb,$(COMMIT_SEEDS))
COVERAGE_UNIT_csr = $(call coverage_seeds,csr,$(CSR_BUILD)/Vkuf_csr,$(CSR_SEEDS))
COVERAGE_UNIT_ingest = $(call coverage_seeds,ingest,$(INGEST_BUILD)/Vkuf_ingest_path,$(INGEST_SEEDS)) \
    $(call coverage_seeds,ram_model,$(INGEST_BUILD)/model/Vkuf_ram_tb,$(INGEST_SEEDS)) \
    $(call coverage_seeds,ram_macro,$(INGEST_BUILD)/macro/Vkuf_ram_tb,$(INGEST_SEEDS),+label=macro)
COVERAGE_UNIT_array-smoke = $(foreach variant,$(ARRAY_SMOKE_VARIANTS),\
    $(call coverage_run,smoke_$(variant),$(ARRAY_SMOKE_BUILD)/$(variant)/Vkuf_tile_array))
COVERAGE_UNITS := tile wm peel commit csr ingest array-smoke

.PHONY: coverage coverage-runs coverage-report coverage-top-extra $(COVERAGE_UNITS:%=coverage-run-%)

coverage:
	$(MAKE) -j $(COVERAGE_JOBS) coverage-runs
	$(MAKE) coverage-report

# The binaries come first, so parallel test runs do not build them side by side
coverage-runs:
	$(MAKE) -j $(COVERAGE_JOBS) $(COVERAGE_BINS)
	$(MAKE) -j $(COVERAGE_JOBS) $(COVERAGE_UNITS:%=coverage-run-%) $(COVERAGE_TESTS:%=$(RUNS)/%/.passed)

$(COVERAGE_UNITS:%=coverage-run-%): coverage-run-%:
	$(COVERAGE_MAKE) $(patsubst $(BUILD)/%,$(COVERAGE_BUILD)/%,$(UNIT_BINS_test-$*))
	@rm -rf $(RUNS)/$@
	@$(COVERAGE_UNIT_$*) touch $(RUNS)/$@/.passed

coverage-report:
	dv/coverage/check.sh $(RUNS) $(COVERAGE_BUILD)/report $(COVERAGE_MIN) $(HARNESS_CASES) \
	    $(COVERAGE_UNITS:%=coverage-run-%) $(COVERAGE_TESTS)

# Top-level cases that only coverage runs
coverage-top-extra: $(HARNESS_BIN)
	$(call harness_cases,$(HARNESS_BIN),full,$(basename $(notdir $(wildcard $(HARNESS_CASES)/cov_*.txt))))
