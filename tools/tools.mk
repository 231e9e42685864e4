# Commands of the synthesis tool, kept here so the rest of the build stays tool-neutral

GATESYN    ?= gatesyn
ASAP7_LIB  ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
FLOW_HOME  ?= /opt/orfs/flow

.PHONY: elab elab-%

# Whole-design read: latches, loops, undriven and multiply driven nets are
# refused. A build takes the file list and parameters of its lint entry.
ELAB_BUILDS ?= $(filter kuf_top kuf_top_d5 kuf_top_d3,$(LINT_BUILDS))
ELAB_BUILDS := $(if $(ELAB_BUILDS),$(ELAB_BUILDS),$(LINT_BUILDS))

elab: $(addprefix elab-,$(ELAB_BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	@command -v $(GATESYN) >/dev/null || { echo "elab: synthesis tool not found"; exit 1; }
	$(GATESYN) lint --top $(LINT_TOP_$*) --rules chip --no-latches --blackbox kuf_clock_gate \
	  -I rtl/include $(subst -G,-G ,$(LINT_PARAMS_$*)) -f rtl/$(or $(LINT_LIST_$*),$*).f \
	  > $(BUILD)/elab/$*.log 2>&1 || { cat $(BUILD)/elab/$*.log; exit 1; }
	@echo "elab $*: clean"

# Synthesis at the slow corner against syn/kuf.sdc: the tile, the array
# (ARRAY_ROWS x ARRAY_SLOTS, 18 x 8 at full size) and the whole design

SYNTH_OUT     := $(BUILD)/synth
SYNTH_SDC     := syn/kuf.sdc
SYNTH_THREADS ?= 2
ARRAY_ROWS    ?= 3
ARRAY_SLOTS   ?= 3

ASAP7_SLOW_LIBS := \
  $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
# The platform's own list for the router, less the clock gates the RTL places
ASAP7_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF*
ASAP7_MACRO_LIBS := \
  $(ASAP7_LIB)/fakeram7_64x256.lib \
  $(ASAP7_LIB)/fakeram7_256x256.lib \
  $(ASAP7_LIB)/fakeram7_2048x39.lib

# $(1) build name, $(2) top, $(3) file list, $(4) further words for the script
define synth_run
	@command -v $(GATESYN) >/dev/null || { echo "synth-$(1): synthesis tool not found"; exit 1; }
	@for lib in $(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS); do \
	  [ -f $$lib ] || { echo "synth-$(1): library $$lib not found"; exit 1; }; done
	@rm -rf $(SYNTH_OUT)/$(1)
	@mkdir -p $(SYNTH_OUT)/$(1)
	@echo "synth-$(1): $(2) from rtl/$(3), log in $(SYNTH_OUT)/$(1)/synth.log"
	@$(GATESYN) tools/synth.tcl top=$(2) out=$(SYNTH_OUT)/$(1) files=rtl/$(3) sdc=$(SYNTH_SDC) \
	  threads=$(SYNTH_THREADS) $(foreach lib,$(ASAP7_SLOW_LIBS),lib=$(lib)) \
	  $(foreach cell,$(ASAP7_DONT_USE),'dont_use=$(cell)') $(4) \
	  > $(SYNTH_OUT)/$(1)/synth.log 2>&1 || { tail -n 20 $(SYNTH_OUT)/$(1)/synth.log; exit 1; }
	@tools/synth_summary.sh $(SYNTH_OUT)/$(1) $(1) $(SYNTH_OUT)/$(1)/$(2).v
endef

.PHONY: synth synth-tile synth-array

synth-tile:
	$(call synth_run,tile,kuf_tile,kuf_tile.f,define=KUF_ASAP7_CELLS)

synth-array:
	$(call synth_run,array,kuf_tile_array,kuf_tile_array.f,define=KUF_ASAP7_CELLS \
	  param=ROWS=$(ARRAY_ROWS) param=SLOTS=$(ARRAY_SLOTS))

synth:
	$(call synth_run,top,kuf_top,kuf_top.f,define=KUF_ASAP7_CELLS define=KUF_ASAP7_MACROS \
	  $(foreach lib,$(ASAP7_MACRO_LIBS),lib=$(lib)))

# Layout through the stock flow on the router, outside CI: the whole design
# at distance 5 with W = 10 (PNR_TOP_PARAMS), the tile and the array of that size

LAYPNR      ?= laypnr
PNR_OUT     := $(BUILD)/pnr
PNR_CORES   ?= 2
PNR_TARGET  ?= finish
PNR_TOP_PARAMS ?= MAX_DISTANCE=5 MAX_WINDOW=10

EQCHECK ?= eqcheck

# $(1) build name, $(2) top, $(3) synthesis build holding the netlist,
# $(4) file list, $(5) parameters and defines of that synthesis for the reference,
# $(6) Liberty files of its macros
define pnr_run
	@command -v $(LAYPNR) >/dev/null || { echo "pnr-$(1): router not found"; exit 1; }
	@[ -f $(FLOW_HOME)/Makefile ] || { echo "pnr-$(1): flow scripts not found in $(FLOW_HOME)"; exit 1; }
	@rm -rf $(PNR_OUT)/$(1)
	@mkdir -p $(PNR_OUT)/$(1)
	@echo "pnr-$(1): $(2), log in $(PNR_OUT)/$(1)/flow.log"
	@$(MAKE) --no-print-directory -C $(PNR_OUT)/$(1) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(ROOT)/syn/pnr/config.mk WORK_HOME=$(PNR_OUT)/$(1) FLOW_HOME=$(FLOW_HOME) \
	  OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(PNR_CORES) \
	  KUF_ROOT=$(ROOT) KUF_PNR_TOP=$(2) KUF_PNR_BUILD=$(1) \
	  KUF_PNR_NETLIST=$(SYNTH_OUT)/$(3)/$(2).v $(PNR_TARGET) \
	  > $(PNR_OUT)/$(1)/flow.log 2>&1 || { tail -n 30 $(PNR_OUT)/$(1)/flow.log; exit 1; }
	@LAYPNR=$(LAYPNR) tools/pnr_summary.sh $(PNR_OUT)/$(1) $(1) $(2)
	@GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) EQUIV_LIBS="$(ASAP7_SLOW_LIBS) $(6)" EQUIV_THREADS=$(PNR_CORES) \
	  tools/equiv.sh $(PNR_OUT)/$(1)/equiv $(2) \
	  $(PNR_OUT)/$(1)/results/asap7/$(1)/base/6_final.v $(SYNTH_OUT)/$(3)/stages rtl/$(4) $(5)
endef

.PHONY: pnr pnr-tile pnr-array synth-pnr synth-pnr-array

synth-pnr:
	$(call synth_run,top_d5,kuf_top,kuf_top.f,define=KUF_ASAP7_CELLS define=KUF_ASAP7_MACROS \
	  $(addprefix param=,$(PNR_TOP_PARAMS)) $(foreach lib,$(ASAP7_MACRO_LIBS),lib=$(lib)))

pnr: synth-pnr
	$(call pnr_run,top_d5,kuf_top,top_d5,kuf_top.f,-D KUF_ASAP7_CELLS -D KUF_ASAP7_MACROS \
	  $(addprefix -G ,$(PNR_TOP_PARAMS)),$(ASAP7_MACRO_LIBS))

pnr-tile: synth-tile
	$(call pnr_run,tile,kuf_tile,tile,kuf_tile.f,-D KUF_ASAP7_CELLS)

synth-pnr-array:
	$(call synth_run,array_d5,kuf_tile_array,kuf_tile_array.f,define=KUF_ASAP7_CELLS \
	  param=ROWS=6 param=SLOTS=2 param=LAYERS=10)

pnr-array: synth-pnr-array
	$(call pnr_run,array_d5,kuf_tile_array,array_d5,kuf_tile_array.f,-D KUF_ASAP7_CELLS \
	  -G ROWS=6 -G SLOTS=2 -G LAYERS=10)

# Concurrent twins of the formal proofs on Poppy: random decodes on the
# 3x3x4 array with every bound checker, the completion checker included, with
# link slices 0, 1 and 3. Poppy exits 1 on $error and on a failed assertion.
# The layer store has no reset, so each run starts it from random two-state
# values of its own seed.

POPPY             ?= poppy
FORMAL_SIM_OUT    := $(BUILD)/formal_sim
FORMAL_SIM_SEEDS  ?= 1 2 3
FORMAL_SIM_SLICES ?= 0 1 3
FORMAL_SIM_WINDOWS ?= 60
FORMAL_SIM_FILES  := -Irtl/include -f rtl/kuf_tile_array.f rtl/checkers/kuf_array_checker.sv \
  rtl/checkers/kuf_link_checker.sv rtl/checkers/kuf_tile_checker.sv \
  rtl/formal/kuf_completion_checker.sv dv/array_smoke/kuf_array_random_tb.sv

.PHONY: formal-sim
formal-sim:
	@command -v $(POPPY) >/dev/null || { echo "formal-sim: simulator not found"; exit 1; }
	@mkdir -p $(FORMAL_SIM_OUT)
	@for slices in $(FORMAL_SIM_SLICES); do for seed in $(FORMAL_SIM_SEEDS); do \
	  log=$(FORMAL_SIM_OUT)/slices$${slices}_seed$${seed}.log; \
	  $(POPPY) sim $(FORMAL_SIM_FILES) --top kuf_array_random_tb -GLINK_SLICES=$$slices \
	    --seed $$seed --two-state=random:$$seed --two-state-module kuf_tile_array \
	    +seed=$$seed +windows=$(FORMAL_SIM_WINDOWS) > $$log 2>&1 \
	    || { grep -v '^poppy: note' $$log | head -n 20; echo "formal-sim: failed, log in $$log"; exit 1; }; \
	  grep -A1 '^array random' $$log || { echo "formal-sim: no summary in $$log"; exit 1; }; \
	done; done

# Netlist tests of the layout build, outside CI: the netlist of make synth-pnr
# in the top-level harness, and the same netlist from unknown state

NETLIST_FILE  := $(SYNTH_OUT)/top_d5/kuf_top.v
NETLIST_OUT   := $(BUILD)/netlist
NETLIST_CASE  := dv/tests/cases/netlist.txt
NETLIST_SEED  ?= 1
ASAP7_CELL_MODELS := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
NETLIST_RAM_MODELS := dv/ingest/kuf_fakeram_models.v
NETLIST_BIN   := $(NETLIST_OUT)/obj/Vkuf_top_tb

.PHONY: test-netlist test-xstart netlist-check

netlist-check:
	@[ -s $(NETLIST_FILE) ] || { echo "netlist $(NETLIST_FILE) missing: run make synth-pnr"; exit 1; }
	@[ -n "$(filter %SEQ_RVT_TT_220101.v,$(ASAP7_CELL_MODELS))" ] || \
	  { echo "cell models not found in $(FLOW_HOME)/platforms/asap7/verilog/stdcell"; exit 1; }

# The simulator's Verilator-compatible build takes the harness unchanged, with
# cell models in place of the checkers, which bind to RTL modules. Verilator
# itself writes about 180 MB of C++ for the distance-5 netlist, and at the
# rate of its first minutes that takes over an hour to compile on two cores.
# The model is built for the same size as the netlist, as the harness's own
# distance-5 build is, and the rounds come at that build's spacing.
$(NETLIST_BIN): $(NETLIST_FILE) $(NETLIST_RAM_MODELS) $(HARNESS_C_DEPS) | netlist-check
	@command -v $(POPPY) >/dev/null || { echo "test-netlist: simulator not found"; exit 1; }
	@rm -rf $(NETLIST_OUT)/obj
	@mkdir -p $(NETLIST_OUT)
	$(POPPY) verilate --cc --exe --build -j $(JOBS) --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN --timescale 1ns/1ps \
	  $(NETLIST_FILE) $(NETLIST_RAM_MODELS) $(addprefix -v ,$(ASAP7_CELL_MODELS)) --top-module kuf_top \
	  -CFLAGS "-std=c++17 -I$(ROOT)/dv/model -I$(ROOT)/dv/harness -I$(ROOT)/sw $(addprefix -DKUF_TB_,$(PNR_TOP_PARAMS))" \
	  -o Vkuf_top_tb $(addprefix $(ROOT)/,$(HARNESS_SRC)) --Mdir $(NETLIST_OUT)/obj \
	  > $(NETLIST_OUT)/build.log 2>&1 || { tail -n 20 $(NETLIST_OUT)/build.log; exit 1; }

test-netlist: netlist-check $(NETLIST_BIN)
	$(NETLIST_BIN) $(HARNESS_D5_SPACING) $(NETLIST_CASE)

test-xstart: netlist-check
	@command -v $(POPPY) >/dev/null || { echo "test-xstart: simulator not found"; exit 1; }
	@mkdir -p $(NETLIST_OUT)
	$(POPPY) sim -nospecify -Irtl/include $(NETLIST_FILE) $(addprefix -v ,$(NETLIST_RAM_MODELS) $(ASAP7_CELL_MODELS)) \
	  dv/netlist/kuf_xstart_tb.sv --top kuf_xstart_tb --seed $(NETLIST_SEED) > $(NETLIST_OUT)/xstart.log 2>&1 || \
	  { grep -m 20 -A1 'ERROR' $(NETLIST_OUT)/xstart.log; tail -n 3 $(NETLIST_OUT)/xstart.log; exit 1; }
	@grep -q '^kuf_xstart_tb: PASS' $(NETLIST_OUT)/xstart.log || \
	  { tail -n 20 $(NETLIST_OUT)/xstart.log; echo "test-xstart: no pass line"; exit 1; }
	@echo "test-xstart: control outputs known from unknown state, log in $(NETLIST_OUT)/xstart.log"
