// Peeling engine reverse pass
//
// We walk a finished BFS list from its last entry back to entry 1. An entry
// still holding a defect sends its parent edge to the edge register, and if
// it has a parent in the list, the parent's defect bit is toggled with a
// read-modify-write before the walk goes on. The edge register also carries
// the end marker of a window.

`include "kuf_defs.vh"

module kuf_peel_reverse #(
    parameter INDEX_W  = 13,
    parameter ENTRY_W  = 34,
    parameter E_LAYER  = 0,
    parameter E_TILE   = 6,
    parameter E_PORT   = 14,
    parameter E_PARENT = 17,
    parameter E_DEFECT = 30
) (
    input wire clk,
    input wire rst_n,

    input  wire               start,
    input  wire [INDEX_W-1:0] start_index,
    output wire               active,
    output wire               cluster_done,

    output reg                ram_ce,
    output reg                ram_we,
    output reg  [INDEX_W-1:0] ram_addr,
    output reg  [ENTRY_W-1:0] ram_wdata,
    input  wire [ENTRY_W-1:0] ram_rdata,

    input  wire end_load,
    output wire edge_free,

    output wire                          edge_valid,
    input  wire                          edge_ready,
    output wire                          edge_end,
    output wire [      `KUF_LAYER_W-1:0] edge_layer,
    output wire [       `KUF_TILE_W-1:0] edge_tile,
    output wire [$clog2(`KUF_PORTS)-1:0] edge_port
);

  localparam PORT_W = $clog2(`KUF_PORTS);
  localparam LAYER_W = `KUF_LAYER_W;
  localparam TILE_W = `KUF_TILE_W;

  // Pass states
  localparam [1:0] REV_IDLE = 2'd0;
  localparam [1:0] REV_READ = 2'd1;
  localparam [1:0] REV_EVAL = 2'd2;
  localparam [1:0] REV_TOGGLE = 2'd3;

  reg  [        1:0] state_reg;
  reg  [        1:0] state_next;
  reg  [INDEX_W-1:0] rev_index_reg;
  reg  [INDEX_W-1:0] rev_parent_reg;
  reg                edge_load;
  reg                pass_done;

  // Edge output register
  reg                edge_valid_reg;
  reg                edge_end_reg;
  reg  [LAYER_W-1:0] edge_layer_reg;
  reg  [ TILE_W-1:0] edge_tile_reg;
  reg  [ PORT_W-1:0] edge_port_reg;
  wire               edge_take;

  assign edge_free = !edge_valid_reg || edge_ready;

  // Walk
  always @(*) begin
    state_next = state_reg;
    edge_load  = 1'b0;
    pass_done  = 1'b0;
    case (state_reg)
      REV_IDLE: begin
        if (start) begin
          state_next = REV_EVAL;
        end
      end
      REV_READ: begin
        state_next = REV_EVAL;
      end
      REV_EVAL: begin
        if (ram_rdata[E_DEFECT] && !edge_free) begin
          state_next = REV_EVAL;
        end else begin
          edge_load = ram_rdata[E_DEFECT];
          if (ram_rdata[E_DEFECT] && (ram_rdata[E_PARENT+:INDEX_W] != {INDEX_W{1'b0}})) begin
            state_next = REV_TOGGLE;
          end else if (rev_index_reg == 1) begin
            pass_done  = 1'b1;
            state_next = REV_IDLE;
          end
        end
      end
      default: begin
        state_next = REV_READ;
      end
    endcase
  end

  // List RAM requests
  always @(*) begin
    ram_ce = 1'b0;
    ram_we = 1'b0;
    ram_addr = rev_index_reg;
    ram_wdata = {!ram_rdata[E_DEFECT], ram_rdata[E_DEFECT-1:0]};
    if (state_reg == REV_READ) begin
      ram_ce = 1'b1;
    end else if (state_reg == REV_EVAL) begin
      if (state_next == REV_TOGGLE) begin
        ram_ce   = 1'b1;
        ram_addr = ram_rdata[E_PARENT+:INDEX_W];
      end else if (state_next == REV_EVAL) begin
        ram_ce   = edge_load || !ram_rdata[E_DEFECT];
        ram_addr = rev_index_reg - 1'b1;
      end
    end else if (state_reg == REV_TOGGLE) begin
      ram_ce   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = rev_parent_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= REV_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // Walk position
  always @(posedge clk) begin
    if (start) begin
      rev_index_reg <= start_index;
    end else if ((state_reg == REV_EVAL) && (state_next == REV_EVAL)
                 && (edge_load || !ram_rdata[E_DEFECT])) begin
      rev_index_reg <= rev_index_reg - 1'b1;
    end else if (state_reg == REV_TOGGLE) begin
      rev_index_reg <= rev_index_reg - 1'b1;
    end
    if (state_next == REV_TOGGLE) begin
      rev_parent_reg <= ram_rdata[E_PARENT+:INDEX_W];
    end
  end

  // Edge output
  assign edge_take = edge_load || end_load;

  always @(posedge clk) begin
    if (!rst_n) begin
      edge_valid_reg <= 1'b0;
    end else if (edge_take) begin
      edge_valid_reg <= 1'b1;
    end else if (edge_ready) begin
      edge_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (edge_take) begin
      edge_end_reg   <= end_load;
      edge_layer_reg <= end_load ? {LAYER_W{1'b0}} : ram_rdata[E_LAYER+:LAYER_W];
      edge_tile_reg  <= end_load ? {TILE_W{1'b0}} : ram_rdata[E_TILE+:TILE_W];
      edge_port_reg  <= end_load ? {PORT_W{1'b0}} : ram_rdata[E_PORT+:PORT_W];
    end
  end

  assign active = (state_reg != REV_IDLE);
  assign cluster_done = pass_done;
  assign edge_valid = edge_valid_reg;
  assign edge_end = edge_end_reg;
  assign edge_layer = edge_layer_reg;
  assign edge_tile = edge_tile_reg;
  assign edge_port = edge_port_reg;

endmodule
