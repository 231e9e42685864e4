// Next neighbour of a BFS list vertex, in edge order

`include "kuf_defs.vh"

module kuf_peel_neighbour #(
    parameter SLOTS = `KUF_SIZE_SLOTS(`KUF_MAX_DISTANCE),
    parameter TILES = `KUF_SIZE_TILES(`KUF_MAX_DISTANCE)
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [        `KUF_PORTS-1:0] cand,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [      `KUF_LAYER_W-1:0] layer,
    input  wire [       `KUF_TILE_W-1:0] tile,
    output reg  [$clog2(`KUF_PORTS)-1:0] port,
    output reg  [$clog2(`KUF_PORTS)-1:0] far_port,
    output reg  [      `KUF_LAYER_W-1:0] far_layer,
    output reg  [       `KUF_TILE_W-1:0] far_tile
);

  localparam TILE_W = `KUF_TILE_W;

  // Tiles in odd rows, for the diagonal neighbour offsets; the table covers
  // every tile index so that no lookup runs past its end
  localparam TILE_CODES = 1 << TILE_W;

  function [TILE_CODES-1:0] odd_row_tiles;
    input integer slots;
    integer code;
    begin
      for (code = 0; code < TILE_CODES; code = code + 1) begin
        odd_row_tiles[code] = (code < TILES) && (((code / slots) % 2) == 1);
      end
    end
  endfunction

  localparam [TILE_CODES-1:0] ODD_ROW = odd_row_tiles(SLOTS);

  wire odd_row;

  assign odd_row = ODD_ROW[tile];

  // Edge order: down, the spatial ports, up. The up port is taken when no
  // other bit is set, so its own bit is never tested.
  always @(*) begin
    if (cand[`KUF_PORT_DOWN]) begin
      port = `KUF_PORT_DOWN;
    end else if (cand[`KUF_PORT_NW]) begin
      port = `KUF_PORT_NW;
    end else if (cand[`KUF_PORT_NE]) begin
      port = `KUF_PORT_NE;
    end else if (cand[`KUF_PORT_SW]) begin
      port = `KUF_PORT_SW;
    end else if (cand[`KUF_PORT_SE]) begin
      port = `KUF_PORT_SE;
    end else begin
      port = `KUF_PORT_UP;
    end
  end

  // Vertex and port at the far end of the edge
  always @(*) begin
    far_layer = layer;
    far_tile  = tile;
    case (port)
      `KUF_PORT_NW: far_tile = tile - SLOTS[TILE_W-1:0] - {{(TILE_W - 1) {1'b0}}, odd_row};
      `KUF_PORT_NE: far_tile = tile - SLOTS[TILE_W-1:0] + {{(TILE_W - 1) {1'b0}}, !odd_row};
      `KUF_PORT_SW: far_tile = tile + SLOTS[TILE_W-1:0] - {{(TILE_W - 1) {1'b0}}, odd_row};
      `KUF_PORT_SE: far_tile = tile + SLOTS[TILE_W-1:0] + {{(TILE_W - 1) {1'b0}}, !odd_row};
      `KUF_PORT_UP: far_layer = layer + 1'b1;
      default: far_layer = layer - 1'b1;
    endcase
    case (port)
      `KUF_PORT_UP: far_port = `KUF_PORT_DOWN;
      `KUF_PORT_DOWN: far_port = `KUF_PORT_UP;
      default: far_port = {1'b0, 2'd3 - port[1:0]};
    endcase
  end

endmodule
