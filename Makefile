# Keelung-UF build and test entry points

ROOT       := $(abspath .)
BUILD      := $(ROOT)/build
VERILATOR  ?= verilator
SLANG      ?= slang
CXXFLAGS_DV := -O2 -std=c++17
JOBS       ?= $(shell nproc)

# Shipped builds checked by lint: file list and top module
LINT_BUILDS :=

# Unit and top-level tests add themselves here
TEST_TARGETS :=

# Unit testbench build: folder, top module, sources, extra options
define verilate_unit
	@mkdir -p $(1)
	$(VERILATOR) --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	    -Irtl/include --top-module $(2) -Mdir $(1) $(4) \
	    -CFLAGS "$(CXXFLAGS_DV) -I$(ROOT)/dv/common" -o V$(2) $(3)
endef

# One run of a unit testbench a seed, stopping at the first failure
define run_seeds
	@for seed in $(2); do \
	    $(1) +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	done
endef

-include $(sort $(wildcard dv/*/unit.mk))
-include dv/coverage/coverage.mk
-include formal/formal.mk
-include tools/tools.mk

.PHONY: all ci lint test elab model clean
all: lint test

# What CI runs, in this order
ci:
	$(MAKE) lint
	$(MAKE) test
	$(MAKE) elab
	$(MAKE) tile-area
	$(MAKE) coverage
	$(MAKE) formal
	$(MAKE) mutants

lint: $(addprefix lint-,$(LINT_BUILDS))

# A build may name another file list (LINT_LIST_), parameters (LINT_PARAMS_)
# and waivers of its own (LINT_WAIVERS_)
lint_list = rtl/$(or $(LINT_LIST_$(1)),$(1)).f

lint-%:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall -Irtl/include rtl/waivers.vlt $(LINT_WAIVERS_$*) \
	  -f $(call lint_list,$*) --top-module $(LINT_TOP_$*) $(LINT_PARAMS_$*)
	$(SLANG) -q -Irtl/include -f $(call lint_list,$*) --top $(LINT_TOP_$*) $(LINT_PARAMS_$*)

test: $(TEST_TARGETS)
	@echo "test: all $(words $(TEST_TARGETS)) targets passed"

clean:
	rm -rf $(BUILD)

# Tile logic cells on the ASAP7 mapping against the area target
.PHONY: tile-area
tile-area:
	syn/tile_area.sh $(BUILD)/tile_area
