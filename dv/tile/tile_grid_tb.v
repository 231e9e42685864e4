`include "kuf_defs.vh"

// Small grid of tiles joined by links and boundary cells, driven straight from the C++ harness
module tile_grid_tb #(
    parameter ROWS        = 6,
    parameter SLOTS       = 2,
    parameter LAYERS      = 6,
    parameter LINK_SLICES = 0
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire [            `KUF_DIST_W-1:0] cfg_distance,
    input  wire [           `KUF_LAYER_W-1:0] cfg_layers,
    input  wire [           `KUF_LAYER_W-1:0] cfg_commit_layers,
    input  wire                               cfg_final,
    input  wire                               cfg_time_edges,
    input  wire [   `KUF_CLASS_WEIGHTS_W-1:0] cfg_weights,
    input  wire                               cmd_valid,
    input  wire [             `KUF_CMD_W-1:0] cmd_code,
    input  wire                               load_valid,
    input  wire [           `KUF_LAYER_W-1:0] load_layer,
    input  wire [             ROWS*SLOTS-1:0] load_defect,
    input  wire [  ROWS*SLOTS*`KUF_LINKS-1:0] load_erasure,
    input  wire [             ROWS*SLOTS-1:0] load_time_erasure,
    input  wire                               acc_valid,
    input  wire [          `KUF_ACC_OP_W-1:0] acc_op,
    input  wire [           `KUF_LAYER_W-1:0] acc_layer,
    input  wire [            `KUF_TILE_W-1:0] acc_tile,
    input  wire                               min_mode,
    output reg                                resp_valid,
    output reg  [            `KUF_WORD_W-1:0] resp_word,
    output reg                                resp_down_full,
    output reg  [             `KUF_PORTS-1:0] resp_far_visited,
    output reg  [             `KUF_PORTS-1:0] resp_role_edge,
    output reg  [             `KUF_PORTS-1:0] resp_role_boundary,
    output wire [             ROWS*SLOTS-1:0] min_valid,
    output wire [ROWS*SLOTS*`KUF_LAYER_W-1:0] min_layer,
    output wire [             ROWS*SLOTS-1:0] tok_valid,
    output wire [   ROWS*SLOTS*`KUF_ID_W-1:0] tok_root,
    input  wire [             ROWS*SLOTS-1:0] tok_ready,
    output wire [             ROWS*SLOTS-1:0] cpl_active,
    output wire [             ROWS*SLOTS-1:0] cpl_odd
);

  localparam TILES = ROWS * SLOTS;
  localparam LINKS = `KUF_LINKS;
  localparam MSG_W = `KUF_MSG_W;
  localparam PORTS = `KUF_PORTS;
  localparam WORD_W = `KUF_WORD_W;

  wire [TILES*LINKS-1:0] lo_req;
  wire [TILES*LINKS*MSG_W-1:0] lo_data;
  wire [TILES*LINKS-1:0] lo_ack;
  wire [TILES*LINKS-1:0] li_req;
  wire [TILES*LINKS*MSG_W-1:0] li_data;
  wire [TILES*LINKS-1:0] li_ack;

  wire [TILES-1:0] tile_resp_valid;
  wire [TILES*WORD_W-1:0] tile_resp_word;
  wire [TILES-1:0] tile_down_full;
  wire [TILES*PORTS-1:0] tile_far_visited;
  wire [TILES*PORTS-1:0] tile_role_edge;
  wire [TILES*PORTS-1:0] tile_role_boundary;

  genvar row;
  genvar slot;
  genvar port;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        localparam TILE = row * SLOTS + slot;
        localparam EVEN = (row % 2 == 0) ? 1 : 0;
        localparam COLUMN = 2 * slot + 1 + EVEN;
        localparam [`KUF_TILE_W-1:0] ID_BASE = TILE + 1;

        // Position pins straight from the conventions, without the array's
        // decoder. Row 0 compares against zero, which lint reports as constant.
        /* verilator lint_off UNSIGNED */
        wire [31:0] distance = {27'd0, cfg_distance};
        wire [31:0] target = {24'd0, acc_tile};
        wire west_slot_hit = (slot - 1 + EVEN >= 0) && (target % SLOTS == slot - 1 + EVEN);
        wire east_slot_hit = (slot + EVEN < SLOTS) && (target % SLOTS == slot + EVEN);

        for (port = 0; port < LINKS; port = port + 1) begin : g_port
          localparam NEAR = TILE * LINKS + port;
          localparam PEER_ROW = row - 1 + 2 * (port / 2);
          localparam PEER_SLOT = slot - 1 + EVEN + port % 2;
          localparam PEER_VALID = (PEER_ROW >= 0) && (PEER_ROW < ROWS) &&
              (PEER_SLOT >= 0) && (PEER_SLOT < SLOTS);
          localparam FAR = (PEER_ROW * SLOTS + PEER_SLOT) * LINKS + (LINKS - 1 - port);

          if (PEER_VALID) begin : g_link
            kuf_tile_link #(
                .LINK_SLICES(LINK_SLICES)
            ) u_link (
                .clk   (clk),
                .rst_n (rst_n),
                .s_req (lo_req[NEAR]),
                .s_data(lo_data[NEAR*MSG_W+:MSG_W]),
                .s_ack (lo_ack[NEAR]),
                .m_req (li_req[FAR]),
                .m_data(li_data[FAR*MSG_W+:MSG_W]),
                .m_ack (li_ack[FAR])
            );
          end else begin : g_edge
            kuf_boundary_cell u_boundary (
                .clk    (clk),
                .rst_n  (rst_n),
                .lo_req (lo_req[NEAR]),
                .lo_data(lo_data[NEAR*MSG_W+:MSG_W]),
                .lo_ack (lo_ack[NEAR]),
                .li_req (li_req[NEAR]),
                .li_data(li_data[NEAR*MSG_W+:MSG_W]),
                .li_ack (li_ack[NEAR])
            );
          end
        end

        kuf_tile #(
            .LAYERS(LAYERS),
            .TILES (TILES)
        ) u_tile (
            .clk               (clk),
            .rst_n             (rst_n),
            .scan_en           (1'b0),
            .id_base           (ID_BASE),
            .row_code          (row <= distance),
            .row_north         (row >= 1 && row <= distance),
            .row_south         (row + 1 <= distance),
            .column_code       (COLUMN + 1 <= distance),
            .column_west       (COLUMN >= 2),
            .column_east       (COLUMN + 2 <= distance),
            .cfg_layers        (cfg_layers),
            .cfg_commit_layers (cfg_commit_layers),
            .cfg_final         (cfg_final),
            .cfg_time_edges    (cfg_time_edges),
            .cfg_weights       (cfg_weights),
            .cmd_valid         (cmd_valid),
            .cmd_code          (cmd_code),
            .load_valid        (load_valid),
            .load_layer        (load_layer),
            .load_defect       (load_defect[TILE]),
            .load_erasure      (load_erasure[TILE*LINKS+:LINKS]),
            .load_time_erasure (load_time_erasure[TILE]),
            .acc_valid         (acc_valid),
            .acc_op            (acc_op),
            .acc_layer         (acc_layer),
            .acc_row_north     (target / SLOTS == row - 1),
            .acc_row_own       (target / SLOTS == row),
            .acc_row_south     (row + 1 < ROWS && target / SLOTS == row + 1),
            .acc_slot_west     (west_slot_hit),
            .acc_slot_own      (target % SLOTS == slot),
            .acc_slot_east     (east_slot_hit),
            .min_mode          (min_mode),
            .lo_req            (lo_req[TILE*LINKS+:LINKS]),
            .lo_data           (lo_data[TILE*LINKS*MSG_W+:LINKS*MSG_W]),
            .lo_ack            (lo_ack[TILE*LINKS+:LINKS]),
            .li_req            (li_req[TILE*LINKS+:LINKS]),
            .li_data           (li_data[TILE*LINKS*MSG_W+:LINKS*MSG_W]),
            .li_ack            (li_ack[TILE*LINKS+:LINKS]),
            .resp_valid        (tile_resp_valid[TILE]),
            .resp_word         (tile_resp_word[TILE*WORD_W+:WORD_W]),
            .resp_down_full    (tile_down_full[TILE]),
            .resp_far_visited  (tile_far_visited[TILE*PORTS+:PORTS]),
            .resp_role_edge    (tile_role_edge[TILE*PORTS+:PORTS]),
            .resp_role_boundary(tile_role_boundary[TILE*PORTS+:PORTS]),
            .min_valid         (min_valid[TILE]),
            .min_layer         (min_layer[TILE*`KUF_LAYER_W+:`KUF_LAYER_W]),
            .tok_valid         (tok_valid[TILE]),
            .tok_root          (tok_root[TILE*`KUF_ID_W+:`KUF_ID_W]),
            .tok_ready         (tok_ready[TILE]),
            .cpl_active        (cpl_active[TILE]),
            .cpl_odd           (cpl_odd[TILE])
        );
        /* verilator lint_on UNSIGNED */
      end
    end
  endgenerate

  // Response OR, combinational so the harness sees the tile latency alone
  integer tile;
  always @* begin
    resp_valid = 1'b0;
    resp_word = {WORD_W{1'b0}};
    resp_down_full = 1'b0;
    resp_far_visited = {PORTS{1'b0}};
    resp_role_edge = {PORTS{1'b0}};
    resp_role_boundary = {PORTS{1'b0}};
    for (tile = 0; tile < TILES; tile = tile + 1) begin
      resp_valid = resp_valid | tile_resp_valid[tile];
      resp_word = resp_word | tile_resp_word[tile*WORD_W+:WORD_W];
      resp_down_full = resp_down_full | tile_down_full[tile];
      resp_far_visited = resp_far_visited | tile_far_visited[tile*PORTS+:PORTS];
      resp_role_edge = resp_role_edge | tile_role_edge[tile*PORTS+:PORTS];
      resp_role_boundary = resp_role_boundary | tile_role_boundary[tile*PORTS+:PORTS];
    end
  end

endmodule
