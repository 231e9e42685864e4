// Registered OR tree
//
// Leaves are ORed in groups of four and registered at every level, so the
// root lags the leaves by exactly LEVELS cycles. Each internal node also takes
// one injected term (s_node) that enters at that node's register. The
// completion tree uses it for token-tree occupancy, which must reach the root
// no later than the tile flags it replaces.

`include "kuf_defs.vh"

module kuf_or_tree #(
    parameter COUNT   = `KUF_TILES,
    parameter WIDTH   = 1,
    parameter RESET_W = 1,
    parameter NODES   = 49
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [COUNT*WIDTH-1:0] s_leaf,
    input  wire [NODES*WIDTH-1:0] s_node,
    output wire [      WIDTH-1:0] m_root
);

  // Tree shape
  `include "kuf_tree.vh"

  localparam LEVELS = tree_levels(COUNT);
  localparam TOTAL = tree_nodes(COUNT);

  wire [TOTAL*WIDTH-1:0] node_bus;

  genvar level;
  genvar node;
  genvar child;

  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      for (node = 0; node < node_count(COUNT, level); node = node + 1) begin : g_node
        localparam SELF = node_offset(COUNT, level) + node;

        wire [4*WIDTH-1:0] child_bits;
        wire [  WIDTH-1:0] merged;
        reg  [  WIDTH-1:0] value_reg;

        // Gather children
        for (child = 0; child < 4; child = child + 1) begin : g_child
          localparam INDEX = 4 * node + child;
          if (INDEX >= node_count(COUNT, level - 1)) begin : g_none
            assign child_bits[child*WIDTH+:WIDTH] = {WIDTH{1'b0}};
          end else if (level == 1) begin : g_leaf
            assign child_bits[child*WIDTH+:WIDTH] = s_leaf[INDEX*WIDTH+:WIDTH];
          end else begin : g_inner
            localparam SOURCE = node_offset(COUNT, level - 1) + INDEX;
            assign child_bits[child*WIDTH+:WIDTH] = node_bus[SOURCE*WIDTH+:WIDTH];
          end
        end

        assign merged = child_bits[0*WIDTH+:WIDTH]
                      | child_bits[1*WIDTH+:WIDTH]
                      | child_bits[2*WIDTH+:WIDTH]
                      | child_bits[3*WIDTH+:WIDTH]
                      | s_node[SELF*WIDTH+:WIDTH];

        // Only the low RESET_W bits are control state
        always @(posedge clk) begin
          if (!rst_n) begin
            value_reg[RESET_W-1:0] <= {RESET_W{1'b0}};
          end else begin
            value_reg[RESET_W-1:0] <= merged[RESET_W-1:0];
          end
        end

        if (RESET_W < WIDTH) begin : g_data
          always @(posedge clk) begin
            value_reg[WIDTH-1:RESET_W] <= merged[WIDTH-1:RESET_W];
          end
        end

        assign node_bus[SELF*WIDTH+:WIDTH] = value_reg;
      end
    end
  endgenerate

  assign m_root = node_bus[(TOTAL-1)*WIDTH+:WIDTH];

endmodule
