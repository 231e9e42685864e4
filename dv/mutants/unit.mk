# Mutant table run, outside the test target

# Build products of each unit test, so a row's copy is compiled before its test runs
MUTANT_BUILD_test-tile = $(TILE_BUILD)/slices0/Vtile_grid_tb $(TILE_BUILD)/slices3/Vtile_grid_tb
MUTANT_BUILD_test-ingest = $(INGEST_BUILD)/Vkuf_ingest_path $(INGEST_BUILD)/model/Vkuf_ram_tb \
    $(INGEST_BUILD)/macro/Vkuf_ram_tb
MUTANT_BUILD_test-csr = $(CSR_BUILD)/Vkuf_csr
MUTANT_BUILD_test-wm = $(foreach variant,$(WM_VARIANTS),$(WM_BUILD)/$(variant)/Vkuf_window_manager)
MUTANT_BUILD_test-peel = $(foreach variant,$(PEEL_VARIANTS),$(PEEL_BUILD)/$(variant)/Vkuf_peel)
MUTANT_BUILD_test-commit = $(COMMIT_BUILD)/Vkuf_commit_tb

.PHONY: mutants
mutants:
	JOBS=$(JOBS) dv/mutants/run.sh

mutant-build-%:
	@test -n "$(MUTANT_BUILD_$*)" || { echo "no build products listed for $*"; exit 1; }
	$(MAKE) $(MUTANT_BUILD_$*)
