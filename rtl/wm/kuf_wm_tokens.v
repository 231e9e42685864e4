// Parity token delivery
//
// A token names the root its parity belongs to. We take one token per cycle,
// drop the ones for the boundary, split the ID into layer and tile and issue a
// TOGGLE_PAR on the access bus. The access bus belongs to the peeling engine
// while peel_mode is high, so no token is taken then.

`include "kuf_defs.vh"

module kuf_wm_tokens #(
    parameter TILES = `KUF_SIZE_TILES(`KUF_MAX_DISTANCE)
) (
    input wire clk,
    input wire rst_n,
    input wire peel_mode,

    input  wire                 token_valid,
    input  wire [`KUF_ID_W-1:0] token_root,
    output wire                 token_ready,

    output wire                    toggle_valid,
    output wire [`KUF_LAYER_W-1:0] toggle_layer,
    output wire [ `KUF_TILE_W-1:0] toggle_tile,
    output wire                    busy
);

  localparam LATENCY = 3;

  reg  [LATENCY-1:0] inflight_reg;
  wire               accept;

  assign token_ready = rst_n && !peel_mode;
  assign accept = token_valid && token_ready && (token_root != {`KUF_ID_W{1'b0}});

  kuf_vertex_split #(
      .TILES(TILES)
  ) u_split (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept),
      .in_id    (token_root),
      .out_valid(toggle_valid),
      .out_layer(toggle_layer),
      .out_tile (toggle_tile)
  );

  // Tokens inside the split
  always @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg <= {LATENCY{1'b0}};
    end else begin
      inflight_reg <= {inflight_reg[LATENCY-2:0], accept};
    end
  end

  assign busy = |inflight_reg;

endmodule
