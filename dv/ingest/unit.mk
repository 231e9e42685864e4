# Syndrome ingest and buffer testbench

INGEST_BUILD := $(BUILD)/ingest
INGEST_SEEDS := 1 2 3
INGEST_SOURCES := $(addprefix $(ROOT)/,$(shell cat rtl/kuf_ingest.f)) \
    $(ROOT)/rtl/checkers/kuf_ingest_checker.sv $(ROOT)/rtl/checkers/kuf_buffer_checker.sv

TEST_TARGETS += test-ingest
LINT_BUILDS += kuf_ingest
LINT_TOP_kuf_ingest := kuf_ingest_path

$(INGEST_BUILD)/Vkuf_ingest_path: $(INGEST_SOURCES) dv/ingest/tb_ingest.cpp dv/common/kuf_check.h \
    rtl/include/kuf_defs.vh
	$(call verilate_unit,$(INGEST_BUILD),kuf_ingest_path,$(INGEST_SOURCES) $(ROOT)/dv/ingest/tb_ingest.cpp)

# RAM wrapper shapes, once with the simulation model and once built from
# testbench models of the macros
INGEST_RAM_SOURCES := $(ROOT)/rtl/common/kuf_ram_sp.v $(ROOT)/dv/ingest/kuf_ram_tb.v

$(INGEST_BUILD)/model/Vkuf_ram_tb: $(INGEST_RAM_SOURCES) dv/ingest/tb_ram.cpp
	$(call verilate_unit,$(INGEST_BUILD)/model,kuf_ram_tb,$(INGEST_RAM_SOURCES) $(ROOT)/dv/ingest/tb_ram.cpp)

$(INGEST_BUILD)/macro/Vkuf_ram_tb: $(INGEST_RAM_SOURCES) dv/ingest/kuf_fakeram_models.v dv/ingest/tb_ram.cpp
	$(call verilate_unit,$(INGEST_BUILD)/macro,kuf_ram_tb,$(INGEST_RAM_SOURCES) \
	    $(ROOT)/dv/ingest/kuf_fakeram_models.v $(ROOT)/dv/ingest/tb_ram.cpp,-DKUF_ASAP7_MACROS)

.PHONY: test-ingest
test-ingest: $(INGEST_BUILD)/Vkuf_ingest_path $(INGEST_BUILD)/model/Vkuf_ram_tb $(INGEST_BUILD)/macro/Vkuf_ram_tb
	@for seed in $(INGEST_SEEDS); do \
	    $(INGEST_BUILD)/model/Vkuf_ram_tb +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	    $(INGEST_BUILD)/macro/Vkuf_ram_tb +seed=$$seed +label=macro +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	    $(INGEST_BUILD)/Vkuf_ingest_path +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	done
