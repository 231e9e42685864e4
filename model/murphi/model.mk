# Murphi models of the tile (message protocol and pipeline), run by make model outside CI

MURPHI_BUILD  := $(BUILD)/murphi
MURPHI_MODELS := tile_protocol tile_pipeline
RUMUR         ?= rumur
MURPHI_CC     ?= cc

$(addprefix $(MURPHI_BUILD)/,$(addsuffix .c,$(MURPHI_MODELS))): $(MURPHI_BUILD)/%.c: model/murphi/%.m
	@mkdir -p $(@D)
	$(RUMUR) --threads 2 $< --output $@

$(addprefix $(MURPHI_BUILD)/,$(MURPHI_MODELS)): $(MURPHI_BUILD)/%: $(MURPHI_BUILD)/%.c
	$(MURPHI_CC) -O2 -mcx16 -o $@ $< -lpthread

# A model fails on a found error, a missing result line or a run past five minutes
.PHONY: model model-murphi
model: model-murphi
model-murphi: $(addprefix $(MURPHI_BUILD)/,$(MURPHI_MODELS))
	@for m in $(MURPHI_MODELS); do \
	    echo "murphi $$m"; \
	    timeout 300 $(MURPHI_BUILD)/$$m > $(MURPHI_BUILD)/$$m.log 2>&1; rc=$$?; \
	    grep -E 'error|No error found|states,' $(MURPHI_BUILD)/$$m.log | tail -3; \
	    if [ $$rc -ne 0 ] || ! grep -q 'No error found' $(MURPHI_BUILD)/$$m.log; then \
	        echo "murphi $$m FAILED (exit $$rc)"; exit 1; \
	    fi; \
	done
