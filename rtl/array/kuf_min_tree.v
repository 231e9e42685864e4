// Registered minimum tree over the tiles' first candidate layers
//
// Each node picks the smallest valid layer of its four children and registers
// it with the winning child's number appended to the index, so the root's
// index is the tile number. Children are ordered by tile, so a tie on layer
// goes to the lower child and the layer compare is the only compare we need.
// All six pair compares of a node run in parallel ahead of a one-hot select.

`include "kuf_defs.vh"

module kuf_min_tree #(
    parameter COUNT   = `KUF_TILES,
    parameter KEY_W   = `KUF_LAYER_W,
    parameter INDEX_W = `KUF_TILE_W
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [      COUNT-1:0] s_valid,
    input  wire [COUNT*KEY_W-1:0] s_key,
    output wire                   m_valid,
    output wire [      KEY_W-1:0] m_key,
    output wire [    INDEX_W-1:0] m_index
);

  // Tree shape
  `include "kuf_tree.vh"

  localparam LEVELS = tree_levels(COUNT);
  localparam TOTAL = tree_nodes(COUNT);
  localparam PATH_W = 2 * LEVELS;

  wire [TOTAL-1:0] valid_bus;
  wire [TOTAL*KEY_W-1:0] key_bus;
  wire [TOTAL*PATH_W-1:0] path_bus;

  genvar level;
  genvar node;
  genvar child;

  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      for (node = 0; node < node_count(COUNT, level); node = node + 1) begin : g_node
        localparam SELF = node_offset(COUNT, level) + node;

        wire [3:0] child_valid;
        wire [4*KEY_W-1:0] child_key;
        wire [4*PATH_W-1:0] child_path;
        reg [3:0] win;
        reg [KEY_W-1:0] win_key;
        reg [PATH_W-1:0] win_path;
        reg valid_reg;
        reg [KEY_W-1:0] key_reg;
        reg [PATH_W-1:0] path_reg;
        integer self_index;
        integer other_index;

        // Gather children
        for (child = 0; child < 4; child = child + 1) begin : g_child
          localparam INDEX = 4 * node + child;
          if (INDEX >= node_count(COUNT, level - 1)) begin : g_none
            assign child_valid[child] = 1'b0;
            assign child_key[child*KEY_W+:KEY_W] = {KEY_W{1'b0}};
            assign child_path[child*PATH_W+:PATH_W] = {PATH_W{1'b0}};
          end else if (level == 1) begin : g_leaf
            assign child_valid[child] = s_valid[INDEX];
            assign child_key[child*KEY_W+:KEY_W] = s_key[INDEX*KEY_W+:KEY_W];
            assign child_path[child*PATH_W+:PATH_W] = {PATH_W{1'b0}};
          end else begin : g_inner
            localparam SOURCE = node_offset(COUNT, level - 1) + INDEX;
            assign child_valid[child] = valid_bus[SOURCE];
            assign child_key[child*KEY_W+:KEY_W] = key_bus[SOURCE*KEY_W+:KEY_W];
            assign child_path[child*PATH_W+:PATH_W] = path_bus[SOURCE*PATH_W+:PATH_W];
          end
        end

        // Pick the winner
        always @* begin
          for (self_index = 0; self_index < 4; self_index = self_index + 1) begin
            win[self_index] = child_valid[self_index];
            for (other_index = 0; other_index < 4; other_index = other_index + 1) begin
              if (other_index < self_index) begin
                if (child_valid[other_index]
                    && child_key[other_index*KEY_W+:KEY_W] <= child_key[self_index*KEY_W+:KEY_W]) begin
                  win[self_index] = 1'b0;
                end
              end else if (other_index > self_index) begin
                if (child_valid[other_index]
                    && child_key[other_index*KEY_W+:KEY_W] < child_key[self_index*KEY_W+:KEY_W]) begin
                  win[self_index] = 1'b0;
                end
              end
            end
          end
        end

        always @* begin
          win_key  = {KEY_W{1'b0}};
          win_path = {PATH_W{1'b0}};
          for (self_index = 0; self_index < 4; self_index = self_index + 1) begin
            win_key = win_key | ({KEY_W{win[self_index]}} & child_key[self_index*KEY_W+:KEY_W]);
            win_path = win_path | ({PATH_W{win[self_index]}} & child_path[self_index*PATH_W+:PATH_W]);
          end
          win_path[2*level-1-:2] = {win[3] | win[2], win[3] | win[1]};
        end

        always @(posedge clk) begin
          if (!rst_n) begin
            valid_reg <= 1'b0;
          end else begin
            valid_reg <= |child_valid;
          end
        end

        always @(posedge clk) begin
          key_reg  <= win_key;
          path_reg <= win_path;
        end

        assign valid_bus[SELF] = valid_reg;
        assign key_bus[SELF*KEY_W+:KEY_W] = key_reg;
        assign path_bus[SELF*PATH_W+:PATH_W] = path_reg;
      end
    end
  endgenerate

  assign m_valid = valid_bus[TOTAL-1];
  assign m_key   = key_bus[(TOTAL-1)*KEY_W+:KEY_W];

  generate
    if (INDEX_W == PATH_W) begin : g_index_exact
      assign m_index = path_bus[(TOTAL-1)*PATH_W+:PATH_W];
    end else if (INDEX_W > PATH_W) begin : g_index_wide
      assign m_index = {{(INDEX_W - PATH_W) {1'b0}}, path_bus[(TOTAL-1)*PATH_W+:PATH_W]};
    end else begin : g_index_narrow
      assign m_index = path_bus[(TOTAL-1)*PATH_W+:INDEX_W];
    end
  endgenerate

endmodule
