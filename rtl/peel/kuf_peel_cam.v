// Recently listed vertices of the peeling engine
//
// Holds the keys (layer, tile) of the last DEPTH vertices appended to the BFS
// list, oldest overwritten first. A candidate that hits here was listed but its
// visited mark may not have reached the response that offered it yet.

`include "kuf_defs.vh"

module kuf_peel_cam #(
    parameter DEPTH = 35,
    parameter KEY_W = `KUF_LAYER_W + `KUF_TILE_W
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             push_valid,
    input  wire [KEY_W-1:0] push_key,
    input  wire [KEY_W-1:0] find_key,
    output wire             find_hit
);

  localparam POINTER_W = $clog2(DEPTH);

  reg  [    DEPTH-1:0] valid_reg;
  reg  [    KEY_W-1:0] key_reg     [0:DEPTH-1];
  reg  [POINTER_W-1:0] write_reg;
  wire [POINTER_W-1:0] write_index;
  wire [    DEPTH-1:0] match;

  // A push in the cycle of a clear lands in entry 0
  assign write_index = clear ? {POINTER_W{1'b0}} : write_reg;

  // Entry valid bits and write pointer
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
      write_reg <= {POINTER_W{1'b0}};
    end else begin
      if (clear) begin
        valid_reg <= {DEPTH{1'b0}};
        write_reg <= {POINTER_W{1'b0}};
      end
      if (push_valid) begin
        valid_reg[write_index] <= 1'b1;
        if (write_index == DEPTH[POINTER_W-1:0] - 1'b1) begin
          write_reg <= {POINTER_W{1'b0}};
        end else begin
          write_reg <= write_index + 1'b1;
        end
      end
    end
  end

  // Keys
  always @(posedge clk) begin
    if (push_valid) begin
      key_reg[write_index] <= push_key;
    end
  end

  // Lookup
  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_match
      assign match[slot] = valid_reg[slot] && (key_reg[slot] == find_key);
    end
  endgenerate

  assign find_hit = |match;

endmodule
