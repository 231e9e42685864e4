# Window manager testbench, built with the full array's depths (trees of
# ceil(log4(144)) = 4 levels and the tile pipeline), with those of a small
# array and with the one-level trees of the distance-3 build

WM_BUILD := $(BUILD)/wm
WM_SOURCES := $(addprefix $(ROOT)/,$(shell cat rtl/kuf_window_manager.f)) \
    $(ROOT)/rtl/checkers/kuf_wm_checker.sv
WM_VARIANTS := full small d3
wm_header = $(shell awk '$$2 == "$(1)" {print $$3}' rtl/include/kuf_defs.vh)
WM_DEPTHS_full := 4 $(call wm_header,KUF_TILE_PIPE_DEPTH) 4
WM_DEPTHS_small := 2 2 2
WM_DEPTHS_d3 := 1 $(call wm_header,KUF_TILE_PIPE_DEPTH) 1
WM_RUN_full := 3
WM_RUN_small := 1
WM_RUN_d3 := 1

TEST_TARGETS += test-wm
LINT_BUILDS += kuf_window_manager
LINT_TOP_kuf_window_manager := kuf_window_manager

wm_depth = $(word $(1),$(WM_DEPTHS_$(2)))

$(WM_BUILD)/%/Vkuf_window_manager: $(WM_SOURCES) dv/wm/tb_wm.cpp rtl/include/kuf_defs.vh rtl/include/kuf_sizes.vh dv/wm/unit.mk
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique \
	    -Irtl/include --top-module kuf_window_manager -Mdir $(@D) \
	    -GCMD_DEPTH=$(call wm_depth,1,$*) -GPIPE_DEPTH=$(call wm_depth,2,$*) \
	    -GCPL_DEPTH=$(call wm_depth,3,$*) \
	    -CFLAGS "$(CXXFLAGS_DV) -DWM_CMD_DEPTH=$(call wm_depth,1,$*) \
	    -DWM_PIPE_DEPTH=$(call wm_depth,2,$*) -DWM_CPL_DEPTH=$(call wm_depth,3,$*)" \
	    -o Vkuf_window_manager $(WM_SOURCES) $(ROOT)/dv/wm/tb_wm.cpp

.PHONY: test-wm
test-wm: $(foreach variant,$(WM_VARIANTS),$(WM_BUILD)/$(variant)/Vkuf_window_manager)
	@for variant in $(WM_VARIANTS); do \
	    case $$variant in full) seeds=$(WM_RUN_full) ;; *) seeds=$(WM_RUN_small) ;; esac; \
	    $(WM_BUILD)/$$variant/Vkuf_window_manager $$seeds +verilator+rand+reset+2 \
	        +verilator+seed+7 || exit 1; \
	done
