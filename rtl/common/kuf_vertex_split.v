// Vertex ID to layer and tile
//
// ID 1 + TILES * layer + tile is split by a multiply with the rounded-up
// reciprocal of TILES, which is exact for every ID below 2^ID_W because the
// shift is ID_W + TILE_W bits. The ID is not checked, so ID 0 must be dropped
// by the caller. Latency is LATENCY cycles and a new ID can enter every cycle.

`include "kuf_defs.vh"

module kuf_vertex_split #(
    parameter TILES = `KUF_SIZE_TILES(`KUF_MAX_DISTANCE)
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    in_valid,
    input  wire [   `KUF_ID_W-1:0] in_id,
    output wire                    out_valid,
    output wire [`KUF_LAYER_W-1:0] out_layer,
    output wire [ `KUF_TILE_W-1:0] out_tile
);

  localparam LATENCY = 3;
  localparam SHIFT = `KUF_ID_W + `KUF_TILE_W;
  localparam RECIPROCAL = ((1 << SHIFT) + TILES - 1) / TILES;
  localparam RECIPROCAL_W = SHIFT + 1;
  localparam PRODUCT_W = `KUF_ID_W + RECIPROCAL_W;

  reg                        valid_reg      [0:LATENCY-1];
  reg     [   `KUF_ID_W-1:0] index_reg;
  reg     [ `KUF_TILE_W-1:0] index_late_reg;
  reg     [`KUF_LAYER_W-1:0] layer_reg;
  reg     [`KUF_LAYER_W-1:0] layer_late_reg;
  reg     [ `KUF_TILE_W-1:0] tile_reg;

  // Only the layer bits of the product are kept, the fraction below them is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [   PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [`KUF_LAYER_W-1:0] quotient;
  wire    [ `KUF_TILE_W-1:0] layer_base;

  integer                    stage;

  // Valid pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < LATENCY; stage = stage + 1) begin
        valid_reg[stage] <= 1'b0;
      end
    end else begin
      valid_reg[0] <= in_valid;
      for (stage = 1; stage < LATENCY; stage = stage + 1) begin
        valid_reg[stage] <= valid_reg[stage-1];
      end
    end
  end

  // Zero-based index
  always @(posedge clk) begin
    index_reg <= in_id - 1'b1;
  end

  // Layer by reciprocal
  assign product  = {{RECIPROCAL_W{1'b0}}, index_reg} * RECIPROCAL[RECIPROCAL_W-1:0];
  assign quotient = product[SHIFT+:`KUF_LAYER_W];

  always @(posedge clk) begin
    index_late_reg <= index_reg[`KUF_TILE_W-1:0];
    layer_reg <= quotient;
  end

  // Tile by remainder
  // Only the low bits matter because the remainder is below 2^TILE_W.
  assign layer_base = {{(`KUF_TILE_W - `KUF_LAYER_W) {1'b0}}, layer_reg} * TILES[`KUF_TILE_W-1:0];

  always @(posedge clk) begin
    layer_late_reg <= layer_reg;
    tile_reg <= index_late_reg - layer_base;
  end

  assign out_valid = valid_reg[LATENCY-1];
  assign out_layer = layer_late_reg;
  assign out_tile  = tile_reg;

endmodule
