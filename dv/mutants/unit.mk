# Mutant table run, outside the test target

.PHONY: mutants
mutants:
	JOBS=$(JOBS) MUTANT_WORK=$${MUTANT_WORK:-$(BUILD)/mutants} dv/mutants/run.sh $(MUTANT_ROWS)

# A row's unit test binaries (UNIT_BINS_ in dv/coverage/coverage.mk), built before its test runs
mutant-build-%:
	@test -n "$(UNIT_BINS_$*)" || { echo "no build products listed for $*"; exit 1; }
	$(MAKE) $(UNIT_BINS_$*)
