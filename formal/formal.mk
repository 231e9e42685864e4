# Formal proofs of the tile array (3x3x4): make formal
#
# The completion tasks run on the whole array with its trees and links. The
# GROW tasks and handshake assume the lemmas that cpl_lemmas (or
# cpl_lemmas_s1 with one retiming slice) proves, so they depend on it.

FORMAL_BUILD := $(abspath $(BUILD))/formal
FORMAL_ARRAY_TASKS := handshake root completion_tree reach_message reach_root reach_completion
FORMAL_TILE_TASKS := tile_ack tile_progress reach_stall reach_full
FORMAL_COMPLETION_TASKS := cpl_lemmas cpl_grow cpl_lemmas_s1 cpl_grow_s1 \
  reach_cpl_idle reach_cpl_grow reach_cpl_step
FORMAL_TASKS := $(FORMAL_ARRAY_TASKS) $(FORMAL_TILE_TASKS) $(FORMAL_COMPLETION_TASKS)
SBY ?= sby
SBY_JOBS ?= 2

.PHONY: formal formal-completion $(addprefix formal-,$(FORMAL_TASKS))
formal: $(addprefix formal-,$(FORMAL_TASKS))
	@echo "formal: all $(words $(FORMAL_TASKS)) tasks gave their expected result"

formal-completion: formal-completion_tree formal-tile_ack formal-tile_progress \
  $(addprefix formal-,$(FORMAL_COMPLETION_TASKS))

formal-handshake formal-cpl_grow: formal-cpl_lemmas
formal-cpl_grow_s1: formal-cpl_lemmas_s1

# Each task runs in its own folder. The prover exits non-zero on any status
# other than the expected one, a timeout or an unknown result included. It
# is kept off make's job server: under make -j2 two tasks that had each
# found a trace waited for a job slot to write it until both timed out.
$(addprefix formal-,$(FORMAL_ARRAY_TASKS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	cd formal && MAKEFLAGS= $(SBY) -j $(SBY_JOBS) -f -d $(FORMAL_BUILD)/kuf_array_$* kuf_array.sby $*

$(addprefix formal-,$(FORMAL_TILE_TASKS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	cd formal && MAKEFLAGS= $(SBY) -j $(SBY_JOBS) -f -d $(FORMAL_BUILD)/kuf_tile_$* kuf_tile.sby $*

$(addprefix formal-,$(FORMAL_COMPLETION_TASKS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	cd formal && MAKEFLAGS= $(SBY) -j $(SBY_JOBS) -f -d $(FORMAL_BUILD)/kuf_completion_$* kuf_completion.sby $*
