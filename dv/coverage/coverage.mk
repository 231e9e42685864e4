# Line and branch coverage of the shipped RTL over the unit, array and top-level tests

# The top-level harness and the array testbench are built once, with the
# simulator's coverage flags, and their test targets run each binary in a
# folder of its own under runs/, where it leaves its log and .dat file and,
# once every run of the target has passed, a .passed stamp. The coverage
# target reruns such a test only when its stamp is missing or older than its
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
coverage_path   = $(patsubst $(BUILD)/%,$(COVERAGE_BUILD)/%,$(1))
COVERAGE_RAND   = +verilator+rand+reset+2 +verilator+seed+

# Start and end of a target's runs
coverage_start  = @rm -rf $(RUNS)/$@
coverage_passed = @touch $(RUNS)/$@/.passed

# Seeded runs in one folder each: folder name, binary, seeds, extra arguments
define coverage_seeds
	@for seed in $(3); do \
	    $(COVERAGE_RUN) $(RUNS)/$@/$(1)_$$seed $(2) +seed=$$seed $(4) $(COVERAGE_RAND)$$seed || exit 1; \
	done
endef

# Tests whose own runs are merged, with the files their runs depend on
COVERAGE_TESTS := test-array test-array-slices3 test-array-d5 test-array-d3 $(HARNESS_TESTS) \
    test-top-writeback-full-rate coverage-top-extra
COVERAGE_HARNESS_DEPS := $(wildcard $(HARNESS_CASES)/*.txt) dv/harness/unit.mk $(COVERAGE_RUN)
$(foreach test,$(filter-out test-top-d5-% test-top-d3-% test-top-slices3-%,$(HARNESS_TESTS)) test-top-writeback-full-rate coverage-top-extra,\
    $(eval COVERAGE_DEPS_$(test) := $(HARNESS_BIN) $(COVERAGE_HARNESS_DEPS)))
COVERAGE_DEPS_test-top-slices3-corners := $(HARNESS_SLICES3_BIN) $(COVERAGE_HARNESS_DEPS)
$(foreach test,$(filter test-top-d5-%,$(HARNESS_TESTS)),\
    $(eval COVERAGE_DEPS_$(test) := $(HARNESS_D5_BIN) $(COVERAGE_HARNESS_DEPS)))
COVERAGE_DEPS_test-top-d3-dist := $(HARNESS_D3_BIN) $(COVERAGE_HARNESS_DEPS)
COVERAGE_DEPS_test-array := $(ARRAY_BUILD)/small_s0/Vkuf_tile_array
COVERAGE_DEPS_test-array-slices3 := $(ARRAY_BUILD)/small_s3/Vkuf_tile_array
COVERAGE_DEPS_test-array-d5 := $(ARRAY_BUILD)/d5_s0/Vkuf_tile_array $(ARRAY_BUILD)/d5_s3/Vkuf_tile_array
COVERAGE_DEPS_test-array-d3 := $(ARRAY_BUILD)/d3_s0/Vkuf_tile_array $(ARRAY_BUILD)/d3_s3/Vkuf_tile_array
$(foreach test,test-array test-array-slices3 test-array-d5 test-array-d3,\
    $(eval COVERAGE_DEPS_$(test) += dv/array/unit.mk $(COVERAGE_RUN)))

define coverage_reuse
$(RUNS)/$(1)/.passed: $(COVERAGE_DEPS_$(1))
	$$(MAKE) --no-print-directory $(1)
endef
$(foreach test,$(COVERAGE_TESTS),$(eval $(call coverage_reuse,$(test))))

COVERAGE_UNITS := tile wm peel commit csr ingest array-smoke

.PHONY: coverage coverage-runs coverage-report coverage-top-extra \
    $(addprefix coverage-run-,$(COVERAGE_UNITS))

coverage:
	$(MAKE) -j $(COVERAGE_JOBS) coverage-runs
	$(MAKE) coverage-report

# The binaries come first, so parallel test runs do not build them side by side
coverage-runs:
	$(MAKE) -j $(COVERAGE_JOBS) $(sort $(foreach test,$(COVERAGE_TESTS),$(filter $(BUILD)/%,$(COVERAGE_DEPS_$(test)))))
	$(MAKE) -j $(COVERAGE_JOBS) $(addprefix coverage-run-,$(COVERAGE_UNITS)) \
	    $(foreach test,$(COVERAGE_TESTS),$(RUNS)/$(test)/.passed)

coverage-report:
	python3 dv/coverage/check.py --runs $(RUNS) --out $(COVERAGE_BUILD)/report \
	    --tests "$(addprefix coverage-run-,$(COVERAGE_UNITS)) $(COVERAGE_TESTS)" \
	    --min-line $(COVERAGE_MIN) --min-branch $(COVERAGE_MIN) \
	    --exclusions dv/coverage/exclusions.tsv --test-plan doc/test_plan.rst \
	    --cases $(HARNESS_CASES) --outside dv/coverage/outside_cases.tsv

# Top-level cases that only coverage runs
coverage-top-extra: $(HARNESS_BIN)
	$(call harness_cases,$(HARNESS_BIN),full,$(basename $(notdir $(wildcard $(HARNESS_CASES)/cov_*.txt))))

# Vertex tile
COVERAGE_TILE := $(call coverage_path,$(TILE_BUILD))
coverage-run-tile:
	$(COVERAGE_MAKE) $(COVERAGE_TILE)/slices0/Vtile_grid_tb $(COVERAGE_TILE)/slices3/Vtile_grid_tb
	$(coverage_start)
	@for slices in 0 3; do \
	    $(COVERAGE_RUN) $(RUNS)/$@/tile_slices$$slices $(COVERAGE_TILE)/slices$$slices/Vtile_grid_tb \
	        --seeds=$(TILE_SEEDS) || exit 1; \
	done
	$(coverage_passed)

# Window manager
COVERAGE_WM := $(call coverage_path,$(WM_BUILD))
coverage-run-wm:
	$(COVERAGE_MAKE) $(foreach variant,$(WM_VARIANTS),$(COVERAGE_WM)/$(variant)/Vkuf_window_manager)
	$(coverage_start)
	$(foreach variant,$(WM_VARIANTS),$(COVERAGE_RUN) $(RUNS)/$@/wm_$(variant) \
	    $(COVERAGE_WM)/$(variant)/Vkuf_window_manager $(WM_RUN_$(variant)) $(COVERAGE_RAND)7 &&) true
	$(coverage_passed)

# Peeling engine
COVERAGE_PEEL := $(call coverage_path,$(PEEL_BUILD))
coverage-run-peel:
	$(COVERAGE_MAKE) $(foreach variant,$(PEEL_VARIANTS),$(COVERAGE_PEEL)/$(variant)/Vkuf_peel)
	$(coverage_start)
	$(call coverage_seeds,peel_array,$(COVERAGE_PEEL)/array/Vkuf_peel,$(PEEL_SEEDS_array))
	$(call coverage_seeds,peel_slow,$(COVERAGE_PEEL)/slow/Vkuf_peel,$(PEEL_SEEDS_slow))
	$(coverage_passed)

# Commit unit and output
COVERAGE_COMMIT := $(call coverage_path,$(COMMIT_BUILD))
coverage-run-commit:
	$(COVERAGE_MAKE) $(COVERAGE_COMMIT)/Vkuf_commit_tb
	$(coverage_start)
	$(call coverage_seeds,commit,$(COVERAGE_COMMIT)/Vkuf_commit_tb,$(COMMIT_SEEDS))
	$(coverage_passed)

# Register block
COVERAGE_CSR := $(call coverage_path,$(CSR_BUILD))
coverage-run-csr:
	$(COVERAGE_MAKE) $(COVERAGE_CSR)/Vkuf_csr
	$(coverage_start)
	$(call coverage_seeds,csr,$(COVERAGE_CSR)/Vkuf_csr,$(CSR_SEEDS))
	$(coverage_passed)

# Ingest path and the RAM wrapper in both shapes
COVERAGE_INGEST := $(call coverage_path,$(INGEST_BUILD))
coverage-run-ingest:
	$(COVERAGE_MAKE) $(COVERAGE_INGEST)/Vkuf_ingest_path $(COVERAGE_INGEST)/model/Vkuf_ram_tb \
	    $(COVERAGE_INGEST)/macro/Vkuf_ram_tb
	$(coverage_start)
	$(call coverage_seeds,ingest,$(COVERAGE_INGEST)/Vkuf_ingest_path,$(INGEST_SEEDS))
	$(call coverage_seeds,ram_model,$(COVERAGE_INGEST)/model/Vkuf_ram_tb,$(INGEST_SEEDS))
	$(call coverage_seeds,ram_macro,$(COVERAGE_INGEST)/macro/Vkuf_ram_tb,$(INGEST_SEEDS),+label=macro)
	$(coverage_passed)

# Tile array smoke test
COVERAGE_ARRAY_SMOKE := $(call coverage_path,$(ARRAY_SMOKE_BUILD))
coverage-run-array-smoke:
	$(COVERAGE_MAKE) $(foreach variant,$(ARRAY_SMOKE_VARIANTS),$(COVERAGE_ARRAY_SMOKE)/$(variant)/Vkuf_tile_array)
	$(coverage_start)
	$(foreach variant,$(ARRAY_SMOKE_VARIANTS),$(COVERAGE_RUN) $(RUNS)/$@/smoke_$(variant) \
	    $(COVERAGE_ARRAY_SMOKE)/$(variant)/Vkuf_tile_array &&) true
	$(coverage_passed)
