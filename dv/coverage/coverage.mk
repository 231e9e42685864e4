# Line and branch coverage of the shipped RTL over the unit, array and top-level tests

# The test binaries are built again by the units' own rules in a second build
# folder, with the simulator's coverage flags and light C++ optimization. The
# runs reuse each unit's variants, seeds and arguments, and write their .dat
# files under runs/.
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_RUNS  := $(COVERAGE_BUILD)/runs
COVERAGE_JOBS  ?= $(JOBS)
COVERAGE_MIN   := 90
COVERAGE_MAKE   = $(MAKE) --no-print-directory BUILD=$(COVERAGE_BUILD) JOBS=$(JOBS) \
    VERILATOR="$(VERILATOR) --coverage-line --coverage-user" CXXFLAGS_DV="-O1 -std=c++17" \
    OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
coverage_path   = $(patsubst $(BUILD)/%,$(COVERAGE_BUILD)/%,$(1))
COVERAGE_RAND   = +verilator+rand+reset+2 +verilator+seed+

COVERAGE_RUN    = dv/coverage/run.sh

# Seeded runs in one folder each: folder prefix, binary, seeds, extra arguments
define coverage_seeds
	@for seed in $(3); do \
	    $(COVERAGE_RUN) $(1)_$$seed $(2) +seed=$$seed $(4) $(COVERAGE_RAND)$$seed || exit 1; \
	done
endef

COVERAGE_UNITS := tile wm peel commit csr ingest array-smoke array top

.PHONY: coverage coverage-runs coverage-report $(addprefix coverage-run-,$(COVERAGE_UNITS))

coverage:
	@rm -rf $(COVERAGE_RUNS)
	$(MAKE) -j $(COVERAGE_JOBS) coverage-runs
	$(MAKE) coverage-report

coverage-runs: $(addprefix coverage-run-,$(COVERAGE_UNITS))

coverage-report:
	python3 dv/coverage/check.py --runs $(COVERAGE_RUNS) --out $(COVERAGE_BUILD)/report \
	    --units "tile wm peel commit csr ingest ram_model ram_macro smoke array top" \
	    --min-line $(COVERAGE_MIN) --min-branch $(COVERAGE_MIN) \
	    --exclusions dv/coverage/exclusions.tsv --test-plan doc/test_plan.rst \
	    --cases $(HARNESS_CASES)

# Vertex tile
COVERAGE_TILE := $(call coverage_path,$(TILE_BUILD))
coverage-run-tile:
	$(COVERAGE_MAKE) $(COVERAGE_TILE)/slices0/Vtile_grid_tb $(COVERAGE_TILE)/slices3/Vtile_grid_tb
	@for slices in 0 3; do \
	    $(COVERAGE_RUN) $(COVERAGE_RUNS)/tile_slices$$slices $(COVERAGE_TILE)/slices$$slices/Vtile_grid_tb \
	        --seeds=$(TILE_SEEDS) || exit 1; \
	done

# Window manager
COVERAGE_WM := $(call coverage_path,$(WM_BUILD))
coverage-run-wm:
	$(COVERAGE_MAKE) $(foreach variant,$(WM_VARIANTS),$(COVERAGE_WM)/$(variant)/Vkuf_window_manager)
	$(foreach variant,$(WM_VARIANTS),$(COVERAGE_RUN) $(COVERAGE_RUNS)/wm_$(variant) \
	    $(COVERAGE_WM)/$(variant)/Vkuf_window_manager $(WM_RUN_$(variant)) $(COVERAGE_RAND)7 &&) true

# Peeling engine
COVERAGE_PEEL := $(call coverage_path,$(PEEL_BUILD))
coverage-run-peel:
	$(COVERAGE_MAKE) $(foreach variant,$(PEEL_VARIANTS),$(COVERAGE_PEEL)/$(variant)/Vkuf_peel)
	$(call coverage_seeds,$(COVERAGE_RUNS)/peel_array,$(COVERAGE_PEEL)/array/Vkuf_peel,$(PEEL_SEEDS_array))
	$(call coverage_seeds,$(COVERAGE_RUNS)/peel_slow,$(COVERAGE_PEEL)/slow/Vkuf_peel,$(PEEL_SEEDS_slow))

# Commit unit and output
COVERAGE_COMMIT := $(call coverage_path,$(COMMIT_BUILD))
coverage-run-commit:
	$(COVERAGE_MAKE) $(COVERAGE_COMMIT)/Vkuf_commit_tb
	$(call coverage_seeds,$(COVERAGE_RUNS)/commit,$(COVERAGE_COMMIT)/Vkuf_commit_tb,$(COMMIT_SEEDS))

# Register block
COVERAGE_CSR := $(call coverage_path,$(CSR_BUILD))
coverage-run-csr:
	$(COVERAGE_MAKE) $(COVERAGE_CSR)/Vkuf_csr
	$(call coverage_seeds,$(COVERAGE_RUNS)/csr,$(COVERAGE_CSR)/Vkuf_csr,$(CSR_SEEDS))

# Ingest path and the RAM wrapper in both shapes
COVERAGE_INGEST := $(call coverage_path,$(INGEST_BUILD))
coverage-run-ingest:
	$(COVERAGE_MAKE) $(COVERAGE_INGEST)/Vkuf_ingest_path $(COVERAGE_INGEST)/model/Vkuf_ram_tb \
	    $(COVERAGE_INGEST)/macro/Vkuf_ram_tb
	$(call coverage_seeds,$(COVERAGE_RUNS)/ingest,$(COVERAGE_INGEST)/Vkuf_ingest_path,$(INGEST_SEEDS))
	$(call coverage_seeds,$(COVERAGE_RUNS)/ram_model,$(COVERAGE_INGEST)/model/Vkuf_ram_tb,$(INGEST_SEEDS))
	$(call coverage_seeds,$(COVERAGE_RUNS)/ram_macro,$(COVERAGE_INGEST)/macro/Vkuf_ram_tb,\
	    $(INGEST_SEEDS),+label=macro)

# Tile array smoke test
COVERAGE_ARRAY_SMOKE := $(call coverage_path,$(ARRAY_SMOKE_BUILD))
coverage-run-array-smoke:
	$(COVERAGE_MAKE) $(foreach variant,$(ARRAY_SMOKE_VARIANTS),$(COVERAGE_ARRAY_SMOKE)/$(variant)/Vkuf_tile_array)
	$(foreach variant,$(ARRAY_SMOKE_VARIANTS),$(COVERAGE_RUN) $(COVERAGE_RUNS)/smoke_$(variant) \
	    $(COVERAGE_ARRAY_SMOKE)/$(variant)/Vkuf_tile_array &&) true

# Tile array against the model. The unit links its testbench without the
# coverage writer, so the coverage build links it here.
COVERAGE_ARRAY := $(call coverage_path,$(ARRAY_BUILD))/small_s0
$(COVERAGE_ARRAY)/Vkuf_tile_array_coverage: $(ARRAY_MODEL) dv/model/kuf_model.h dv/array/tb_array.cpp
	$(COVERAGE_MAKE) $(@D)/libVkuf_tile_array.a
	$(CXX) -O1 -std=c++17 -faligned-new -DVERILATOR=1 -DVM_COVERAGE=1 -DVM_SC=0 -DVM_TIMING=0 \
	    -DVM_TRACE=0 -DVM_TRACE_FST=0 -DVM_TRACE_VCD=0 \
	    -I$(@D) -I$(ARRAY_VROOT)/include -I$(ARRAY_VROOT)/include/vltstd -Idv/model \
	    -o $@ dv/array/tb_array.cpp $(ARRAY_MODEL) \
	    $(@D)/libVkuf_tile_array.a $(@D)/libverilated.a -pthread -latomic

.PHONY: $(COVERAGE_ARRAY)/Vkuf_tile_array_coverage
coverage-run-array: $(COVERAGE_ARRAY)/Vkuf_tile_array_coverage
	$(call coverage_seeds,$(COVERAGE_RUNS)/array,$<,$(ARRAY_SEEDS),$(ARRAY_RUN_ARGS))

# Top level: every case file in its own run
COVERAGE_CASES := $(basename $(notdir $(sort $(wildcard $(HARNESS_CASES)/*.txt))))
COVERAGE_HARNESS_BIN := $(call coverage_path,$(HARNESS_BIN))

coverage-harness:
	$(COVERAGE_MAKE) $(COVERAGE_HARNESS_BIN)

coverage-run-top: $(addprefix coverage-case-,$(COVERAGE_CASES))

coverage-case-%: coverage-harness
	@$(COVERAGE_RUN) $(COVERAGE_RUNS)/top_$* $(COVERAGE_HARNESS_BIN) $(ROOT)/$(HARNESS_CASES)/$*.txt

.PHONY: coverage-harness coverage-run-top
