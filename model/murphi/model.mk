# Murphi models of the tile (message protocol, pipeline and weighted protocol), run by make model outside CI

MURPHI_BUILD  := $(BUILD)/murphi
MURPHI_MODELS := tile_protocol tile_pipeline
MURPHI_WEIGHT_MODELS := tile_weights tile_weights_rule
RUMUR         ?= rumur
MURPHI_CC     ?= cc
MURPHI_ALL    := $(MURPHI_MODELS) $(MURPHI_WEIGHT_MODELS)

$(addprefix $(MURPHI_BUILD)/,$(addsuffix .c,$(filter-out tile_weights_rule,$(MURPHI_ALL)))): \
  $(MURPHI_BUILD)/%.c: model/murphi/%.m
	@mkdir -p $(@D)
	$(RUMUR) --threads 2 $< --output $@

# The weighted model once more, with roots also compared over an edge that
# the rule makes full before its bit is stored
$(MURPHI_BUILD)/tile_weights_rule.m: model/murphi/tile_weights.m
	@mkdir -p $(@D)
	sed 's/^  COMPARE_ON_RULE: false;/  COMPARE_ON_RULE: true;/' $< > $@
	grep -q '^  COMPARE_ON_RULE: true;' $@

$(MURPHI_BUILD)/tile_weights_rule.c: $(MURPHI_BUILD)/tile_weights_rule.m
	$(RUMUR) --threads 2 $< --output $@

$(addprefix $(MURPHI_BUILD)/,$(MURPHI_ALL)): $(MURPHI_BUILD)/%: $(MURPHI_BUILD)/%.c
	$(MURPHI_CC) -O2 -mcx16 -o $@ $< -lpthread

# A model fails on a found error, a missing result line or a run past its
# time limit. The weighted models and the pipeline also prove a liveness
# property after the search, which takes longer than the search itself.
murphi_run = \
	for m in $(1); do \
	    echo "murphi $$m"; \
	    timeout $(2) $(MURPHI_BUILD)/$$m > $(MURPHI_BUILD)/$$m.log 2>&1; rc=$$?; \
	    grep -E 'error|No error found|states,' $(MURPHI_BUILD)/$$m.log | tail -3; \
	    if [ $$rc -ne 0 ] || ! grep -q 'No error found' $(MURPHI_BUILD)/$$m.log; then \
	        echo "murphi $$m FAILED (exit $$rc)"; exit 1; \
	    fi; \
	done

.PHONY: model model-murphi model-weights
model: model-murphi model-weights
model-murphi: $(addprefix $(MURPHI_BUILD)/,$(MURPHI_MODELS))
	@$(call murphi_run,tile_protocol,300)
	@$(call murphi_run,tile_pipeline,900)
model-weights: $(addprefix $(MURPHI_BUILD)/,$(MURPHI_WEIGHT_MODELS))
	@$(call murphi_run,$(MURPHI_WEIGHT_MODELS),900)
