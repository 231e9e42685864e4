# Formal proofs of the tile array (3x3x4): make formal
#
# Bounded completion is proved in three parts: the completion tree on the
# array, and the acknowledge and scan bounds on one tile.

FORMAL_BUILD := $(BUILD)/formal
FORMAL_ARRAY_TASKS := handshake root completion_tree reach_message reach_root reach_completion
FORMAL_TILE_TASKS := tile_ack tile_progress reach_stall
FORMAL_TASKS := $(FORMAL_ARRAY_TASKS) $(FORMAL_TILE_TASKS)
SBY ?= sby

.PHONY: formal formal-completion $(addprefix formal-,$(FORMAL_TASKS))
formal: $(addprefix formal-,$(FORMAL_TASKS))
	@echo "formal: all $(words $(FORMAL_TASKS)) tasks gave their expected result"

formal-completion: formal-completion_tree formal-tile_ack formal-tile_progress

# Each task runs in its own folder. The prover exits non-zero on any status
# other than the expected one, a timeout or an unknown result included.
$(addprefix formal-,$(FORMAL_ARRAY_TASKS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	cd formal && $(SBY) -f -d $(FORMAL_BUILD)/kuf_array_$* kuf_array.sby $*

$(addprefix formal-,$(FORMAL_TILE_TASKS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	cd formal && $(SBY) -f -d $(FORMAL_BUILD)/kuf_tile_$* kuf_tile.sby $*
