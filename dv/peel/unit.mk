# Peeling engine testbench

PEEL_BUILD := $(BUILD)/peel
PEEL_RTL := $(shell sed 's/^/$(subst /,\/,$(ROOT))\//' rtl/kuf_peel.f) \
    $(ROOT)/rtl/checkers/kuf_peel_checker.sv
PEEL_MODEL := $(ROOT)/dv/model/kuf_model.cpp $(ROOT)/dv/model/kuf_window.cpp

TEST_TARGETS += test-peel
LINT_BUILDS += kuf_peel
LINT_TOP_kuf_peel := kuf_peel

# Access latency, min-tree depth and credits of each build: the full-size
# array's own depths (fan-out 4 trees over 144 tiles) with the default
# credits, and slower trees with two credits.
PEEL_VARIANTS := array slow
PEEL_PARAMS_array := 10 4 4
PEEL_PARAMS_slow := 11 8 2
PEEL_SEEDS_array := 1 2 3
PEEL_SEEDS_slow := 4 5

define PEEL_BUILD_RULE
$(PEEL_BUILD)/$(1)/Vkuf_peel: $(PEEL_RTL) rtl/kuf_peel.f $(ROOT)/dv/peel/tb_peel.cpp $(PEEL_MODEL) rtl/include/kuf_defs.vh rtl/include/kuf_sizes.vh dv/model/kuf_model.h dv/common/kuf_window_spec.h
	@mkdir -p $(PEEL_BUILD)/$(1)
	$(VERILATOR) --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	    -Irtl/include --top-module kuf_peel -Mdir $(PEEL_BUILD)/$(1) \
	    -GACC_LATENCY=$(word 1,$(PEEL_PARAMS_$(1))) -GMIN_DEPTH=$(word 2,$(PEEL_PARAMS_$(1))) \
	    -GCREDITS=$(word 3,$(PEEL_PARAMS_$(1))) \
	    -CFLAGS "$(CXXFLAGS_DV) -I$(ROOT)/dv/model -I$(ROOT)/dv/common -DPEEL_ACC_LATENCY=$(word 1,$(PEEL_PARAMS_$(1))) -DPEEL_MIN_DEPTH=$(word 2,$(PEEL_PARAMS_$(1)))" \
	    -o Vkuf_peel $(PEEL_RTL) $(ROOT)/dv/peel/tb_peel.cpp $(PEEL_MODEL)
endef
$(foreach variant,$(PEEL_VARIANTS),$(eval $(call PEEL_BUILD_RULE,$(variant))))

.PHONY: test-peel
test-peel: $(foreach variant,$(PEEL_VARIANTS),$(PEEL_BUILD)/$(variant)/Vkuf_peel)
	@for run in $(foreach v,$(PEEL_VARIANTS),$(foreach s,$(PEEL_SEEDS_$(v)),$(v):$(s))); do \
	    variant=$${run%%:*}; seed=$${run##*:}; \
	    $(PEEL_BUILD)/$$variant/Vkuf_peel +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed \
	        || { echo "test-peel: $$variant seed $$seed failed"; exit 1; }; \
	done

# Peel cycles per window at distance 17, p = 0.1%, not part of the test run
.PHONY: peel-budget
peel-budget: $(PEEL_BUILD)/array/Vkuf_peel
	$(PEEL_BUILD)/array/Vkuf_peel +seed=1 +budget=1000

# Line coverage of the engine on one seed of the narrow build
.PHONY: peel-coverage
peel-coverage:
	@mkdir -p $(PEEL_BUILD)/coverage
	$(VERILATOR) --cc --exe --build -j 2 --assert --coverage-line \
	    -Irtl/include --top-module kuf_peel -Mdir $(PEEL_BUILD)/coverage \
	    -GACC_LATENCY=10 -GMIN_DEPTH=4 -GCREDITS=2 \
	    -CFLAGS "$(CXXFLAGS_DV) -I$(ROOT)/dv/model -I$(ROOT)/dv/common -DPEEL_ACC_LATENCY=10 -DPEEL_MIN_DEPTH=4" \
	    -o Vkuf_peel $(PEEL_RTL) $(ROOT)/dv/peel/tb_peel.cpp $(PEEL_MODEL)
	cd $(PEEL_BUILD)/coverage && ./Vkuf_peel +seed=5 && \
	    verilator_coverage --annotate annotated --annotate-min 1 coverage.dat
