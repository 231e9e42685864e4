# Vertex tile testbench: a 6 x 2 grid of tiles against the decode rules, link slices 0 and 3

TILE_BUILD    := $(BUILD)/tile
TILE_RTL      := $(shell cat rtl/kuf_tile.f)
TILE_CHECKERS := rtl/checkers/kuf_link_checker.sv rtl/checkers/kuf_tile_checker.sv
TILE_DEPS     := $(TILE_RTL) $(TILE_CHECKERS) rtl/include/kuf_defs.vh rtl/kuf_tile.f \
    dv/tile/tile_grid_tb.v dv/tile/tb_tile.cpp dv/tile/unit.mk
TILE_SEEDS    := 400

TEST_TARGETS += test-tile
LINT_BUILDS += kuf_tile
LINT_TOP_kuf_tile := kuf_tile

$(TILE_BUILD)/slices%/Vtile_grid_tb: $(TILE_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build -j 2 --assert -Wno-REDEFMACRO \
	    --x-assign unique --x-initial unique \
	    -Irtl/include --top-module tile_grid_tb -GLINK_SLICES=$* -Mdir $(@D) \
	    -CFLAGS "$(CXXFLAGS_DV) -DTB_SLICES=$*" -o Vtile_grid_tb \
	    $(TILE_RTL) $(TILE_CHECKERS) dv/tile/tile_grid_tb.v $(ROOT)/dv/tile/tb_tile.cpp

.PHONY: test-tile
test-tile: $(TILE_BUILD)/slices0/Vtile_grid_tb $(TILE_BUILD)/slices3/Vtile_grid_tb
	$(TILE_BUILD)/slices0/Vtile_grid_tb --seeds=$(TILE_SEEDS)
	$(TILE_BUILD)/slices3/Vtile_grid_tb --seeds=$(TILE_SEEDS)

# Murphi models of the tile protocol and pipeline (make model, outside CI)
-include model/murphi/model.mk
