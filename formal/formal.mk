# Formal proofs of the tile array (3x3x4): make formal

FORMAL_BUILD := $(BUILD)/formal
FORMAL_TASKS := handshake root completion reach_message reach_root reach_completion
SBY ?= sby

.PHONY: formal $(addprefix formal-,$(FORMAL_TASKS))
formal: $(addprefix formal-,$(FORMAL_TASKS))
	@echo "formal: all $(words $(FORMAL_TASKS)) tasks gave their expected result"

# Each task runs in its own folder. The prover exits non-zero on any status
# other than the expected one, a timeout or an unknown result included.
$(addprefix formal-,$(FORMAL_TASKS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	cd formal && $(SBY) -f -d $(FORMAL_BUILD)/kuf_array_$* kuf_array.sby $*
