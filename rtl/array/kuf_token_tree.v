// Parity token collection tree
//
// Tokens climb a tree of nodes with four children each. A node holds up to
// two tokens and offers ready to its children only while it has a free entry,
// so ready is a register output and no handshake path crosses a level. A
// round-robin pointer per node picks among the children. Every node reports
// whether it holds a token (node_busy) so the completion tree can count it.

`include "kuf_defs.vh"

module kuf_token_tree #(
    parameter COUNT  = `KUF_TILES,
    parameter DATA_W = `KUF_ID_W,
    parameter NODES  = 49
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [       COUNT-1:0] s_valid,
    input  wire [COUNT*DATA_W-1:0] s_data,
    output wire [       COUNT-1:0] s_ready,
    output wire                    m_valid,
    output wire [      DATA_W-1:0] m_data,
    input  wire                    m_ready,
    output wire [       NODES-1:0] node_busy
);

  // Tree shape
  `include "kuf_tree.vh"

  localparam LEVELS = tree_levels(COUNT);
  localparam TOTAL = tree_nodes(COUNT);

  wire [TOTAL-1:0] out_valid_bus;
  wire [TOTAL*DATA_W-1:0] out_data_bus;
  wire [TOTAL-1:0] out_ready_bus;
  wire [TOTAL*4-1:0] grant_bus;

  genvar level;
  genvar node;
  genvar child;
  genvar tile;

  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      for (node = 0; node < node_count(COUNT, level); node = node + 1) begin : g_node
        localparam SELF = node_offset(COUNT, level) + node;

        wire [3:0] child_valid;
        wire [4*DATA_W-1:0] child_data;
        reg [3:0] grant;
        reg [DATA_W-1:0] push_data;
        reg [1:0] pick;
        reg [1:0] count_reg;
        reg head_reg;
        reg [1:0] last_reg;
        reg [DATA_W-1:0] entry0_reg;
        reg [DATA_W-1:0] entry1_reg;
        wire push;
        wire pop;
        wire tail;
        reg [1:0] slot;
        integer offset;

        // Gather children
        for (child = 0; child < 4; child = child + 1) begin : g_child
          localparam INDEX = 4 * node + child;
          if (INDEX >= node_count(COUNT, level - 1)) begin : g_none
            assign child_valid[child] = 1'b0;
            assign child_data[child*DATA_W+:DATA_W] = {DATA_W{1'b0}};
          end else if (level == 1) begin : g_leaf
            assign child_valid[child] = s_valid[INDEX];
            assign child_data[child*DATA_W+:DATA_W] = s_data[INDEX*DATA_W+:DATA_W];
          end else begin : g_inner
            localparam SOURCE = node_offset(COUNT, level - 1) + INDEX;
            assign child_valid[child] = out_valid_bus[SOURCE];
            assign child_data[child*DATA_W+:DATA_W] = out_data_bus[SOURCE*DATA_W+:DATA_W];
          end
        end

        // Round-robin pick after the last grant
        always @* begin
          grant = 4'b0000;
          pick  = last_reg;
          for (offset = 4; offset >= 1; offset = offset - 1) begin
            slot = last_reg + offset[1:0];
            if (child_valid[slot]) begin
              pick = slot;
            end
          end
          if (count_reg != 2'd2 && |child_valid) begin
            grant[pick] = 1'b1;
          end
          push_data = child_data[pick*DATA_W+:DATA_W];
        end

        // Two-entry queue
        assign push = |grant;
        assign pop  = (count_reg != 2'd0) && out_ready_bus[SELF];
        assign tail = head_reg ^ (count_reg == 2'd1);

        always @(posedge clk) begin
          if (!rst_n) begin
            count_reg <= 2'd0;
            head_reg  <= 1'b0;
            last_reg  <= 2'd3;
          end else begin
            count_reg <= count_reg + {1'b0, push} - {1'b0, pop};
            if (pop) begin
              head_reg <= ~head_reg;
            end
            if (push) begin
              last_reg <= pick;
            end
          end
        end

        always @(posedge clk) begin
          if (push && !tail) begin
            entry0_reg <= push_data;
          end
          if (push && tail) begin
            entry1_reg <= push_data;
          end
        end

        assign out_valid_bus[SELF] = (count_reg != 2'd0);
        assign out_data_bus[SELF*DATA_W+:DATA_W] = head_reg ? entry1_reg : entry0_reg;
        assign grant_bus[SELF*4+:4] = grant;
        assign node_busy[SELF] = (count_reg != 2'd0);

        // Parent handshake
        if (level == LEVELS) begin : g_root
          assign out_ready_bus[SELF] = m_ready;
        end else begin : g_inner_ready
          localparam PARENT = node_offset(COUNT, level + 1) + (node >> 2);
          assign out_ready_bus[SELF] = grant_bus[PARENT*4+(node&3)];
        end
      end
    end
  endgenerate

  generate
    for (tile = 0; tile < COUNT; tile = tile + 1) begin : g_leaf_ready
      assign s_ready[tile] = grant_bus[(tile>>2)*4+(tile&3)];
    end
  endgenerate

  assign m_valid = out_valid_bus[TOTAL-1];
  assign m_data  = out_data_bus[(TOTAL-1)*DATA_W+:DATA_W];

endmodule
