// Command broadcast tree
//
// Every tile sees the command, configuration, load and access fields through
// the same number of registers. Each register drives at most four others, so
// level l holds ceil(COUNT / 4^l) copies and the tiles hang off level 1.
// Per-tile lane data (defect and time-erasure bits and the erasure image) has
// fan-out one or two and only needs the matching delay, so it runs through a
// plain pipeline.

`include "kuf_defs.vh"

module kuf_cmd_tree #(
    parameter COUNT   = `KUF_TILES,
    parameter VALID_W = 3,
    parameter DATA_W  = 8,
    parameter LANE_W  = 8
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [      VALID_W-1:0] s_valid,
    input  wire [       DATA_W-1:0] s_data,
    input  wire [       LANE_W-1:0] s_lane,
    output wire [COUNT*VALID_W-1:0] m_valid,
    output wire [ COUNT*DATA_W-1:0] m_data,
    output wire [       LANE_W-1:0] m_lane
);

  // Tree shape
  `include "kuf_tree.vh"

  localparam LEVELS = tree_levels(COUNT);
  localparam NODES = tree_nodes(COUNT);

  wire [NODES*VALID_W-1:0] valid_bus;
  wire [ NODES*DATA_W-1:0] data_bus;

  genvar level;
  genvar node;
  genvar tile;

  // Fan-out registers
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      for (node = 0; node < node_count(COUNT, level); node = node + 1) begin : g_node
        localparam SELF = node_offset(COUNT, level) + node;
        localparam PARENT = node_offset(COUNT, level + 1) + (node >> 2);

        wire [VALID_W-1:0] source_valid;
        wire [ DATA_W-1:0] source_data;
        reg  [VALID_W-1:0] valid_reg;
        reg  [ DATA_W-1:0] data_reg;

        if (level == LEVELS) begin : g_root
          assign source_valid = s_valid;
          assign source_data  = s_data;
        end else begin : g_inner
          assign source_valid = valid_bus[PARENT*VALID_W+:VALID_W];
          assign source_data  = data_bus[PARENT*DATA_W+:DATA_W];
        end

        always @(posedge clk) begin
          if (!rst_n) begin
            valid_reg <= {VALID_W{1'b0}};
          end else begin
            valid_reg <= source_valid;
          end
        end

        always @(posedge clk) begin
          data_reg <= source_data;
        end

        assign valid_bus[SELF*VALID_W+:VALID_W] = valid_reg;
        assign data_bus[SELF*DATA_W+:DATA_W] = data_reg;
      end
    end
  endgenerate

  // Tile taps
  generate
    for (tile = 0; tile < COUNT; tile = tile + 1) begin : g_tap
      localparam LEAF = tile >> 2;
      assign m_valid[tile*VALID_W+:VALID_W] = valid_bus[LEAF*VALID_W+:VALID_W];
      assign m_data[tile*DATA_W+:DATA_W] = data_bus[LEAF*DATA_W+:DATA_W];
    end
  endgenerate

  // Lane delay
  reg [LEVELS*LANE_W-1:0] lane_reg;

  generate
    if (LEVELS == 1) begin : g_lane_one
      always @(posedge clk) begin
        lane_reg <= s_lane;
      end
    end else begin : g_lane_many
      always @(posedge clk) begin
        lane_reg <= {lane_reg[(LEVELS-1)*LANE_W-1:0], s_lane};
      end
    end
  endgenerate

  assign m_lane = lane_reg[(LEVELS-1)*LANE_W+:LANE_W];

endmodule
