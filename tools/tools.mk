# Commands of the synthesis tool, kept here so the rest of the build stays tool-neutral

GATESYN    ?= gatesyn
ASAP7_LIB  ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
FLOW_HOME  ?= /opt/orfs/flow

.PHONY: elab elab-%

# Whole-design read: latches, loops, undriven and multiply driven nets are refused
ELAB_BUILDS ?= $(filter kuf_top,$(LINT_BUILDS))
ELAB_BUILDS := $(if $(ELAB_BUILDS),$(ELAB_BUILDS),$(LINT_BUILDS))

elab: $(addprefix elab-,$(ELAB_BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	@command -v $(GATESYN) >/dev/null || { echo "elab: synthesis tool not found"; exit 1; }
	$(GATESYN) lint --top $(LINT_TOP_$*) --rules chip --no-latches --blackbox kuf_clock_gate \
	  -I rtl/include -f rtl/$*.f > $(BUILD)/elab/$*.log 2>&1 || { cat $(BUILD)/elab/$*.log; exit 1; }
	@echo "elab $*: clean"
