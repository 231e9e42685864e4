// Vertex tile array
//
// ROWS x SLOTS tiles, each holding LAYERS vertex layers, are joined to their
// diagonal neighbours by one tile link per direction. Ports with no tile
// behind them end in a boundary cell. The window manager reaches every tile
// through the command tree, and the tiles answer through the completion, access
// response, min and token trees, all registered with fan-out or fan-in four so
// every tree is LEVELS = ceil(log4(TILES)) registers deep. The window's class
// weights are put into the tile frame here and ride the command tree with the
// other per-window settings, so every tree branch holds its own copy.

`include "kuf_defs.vh"

module kuf_tile_array #(
    parameter ROWS  /* verilator public */        = `KUF_ROWS,
    parameter SLOTS  /* verilator public */       = `KUF_SLOTS,
    parameter LAYERS  /* verilator public */      = `KUF_LAYERS,
    parameter LINK_SLICES  /* verilator public */ = 0
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            scan_en,
    input  wire [         `KUF_DIST_W-1:0] cfg_distance,
    input  wire [        `KUF_LAYER_W-1:0] cfg_layers,
    input  wire [        `KUF_LAYER_W-1:0] cfg_commit_layers,
    input  wire                            cfg_final,
    input  wire                            cfg_time_edges,
    input  wire                            cfg_basis,
    input  wire [`KUF_CLASS_WEIGHTS_W-1:0] cfg_weights,
    input  wire                            cmd_valid,
    input  wire [          `KUF_CMD_W-1:0] cmd_code,
    input  wire                            load_valid,
    input  wire [        `KUF_LAYER_W-1:0] load_layer,
    input  wire [          ROWS*SLOTS-1:0] load_defect,
    input  wire [(ROWS-1)*(2*SLOTS+1)-1:0] load_erasure,
    input  wire [          ROWS*SLOTS-1:0] load_time_erasure,
    input  wire                            acc_valid,
    input  wire [       `KUF_ACC_OP_W-1:0] acc_op,
    input  wire [        `KUF_LAYER_W-1:0] acc_layer,
    input  wire [         `KUF_TILE_W-1:0] acc_tile,
    output wire                            acc_resp_valid,
    output wire [         `KUF_WORD_W-1:0] acc_resp_word,
    output wire                            acc_resp_down_full,
    output wire [          `KUF_PORTS-1:0] acc_resp_far_visited,
    output wire [          `KUF_PORTS-1:0] acc_resp_role_edge,
    output wire [          `KUF_PORTS-1:0] acc_resp_role_boundary,
    input  wire                            min_mode,
    output wire                            min_valid,
    output wire [        `KUF_LAYER_W-1:0] min_layer,
    output wire [         `KUF_TILE_W-1:0] min_tile,
    output wire                            token_valid,
    output wire [           `KUF_ID_W-1:0] token_root,
    input  wire                            token_ready,
    output wire                            cpl_active,
    output wire                            cpl_odd
);

  // Tree shape
  `include "kuf_tree.vh"

  localparam TILES = ROWS * SLOTS;
  localparam DATA_ROWS = ROWS - 1;
  localparam DATA_COLS = 2 * SLOTS + 1;
  localparam DATA_BITS = DATA_ROWS * DATA_COLS;
  localparam LEVELS = tree_levels(TILES);
  localparam NODES = tree_nodes(TILES);
  localparam MSG_W = `KUF_MSG_W;
  localparam PORTS = `KUF_PORTS;
  localparam LINKS = `KUF_LINKS;

  // Exported depths, read by the window manager and the testbenches
  /* verilator lint_off UNUSEDPARAM */
  localparam CMD_DEPTH  /* verilator public */ = LEVELS;
  localparam PIPE_DEPTH  /* verilator public */ = `KUF_TILE_PIPE_DEPTH;
  localparam CPL_DEPTH  /* verilator public */ = LEVELS;
  localparam ACC_DEPTH = LEVELS;
  localparam ACC_LATENCY  /* verilator public */ = CMD_DEPTH + PIPE_DEPTH + ACC_DEPTH;
  localparam MIN_DEPTH  /* verilator public */ = LEVELS;
  localparam TOKEN_DEPTH = LEVELS;
  /* verilator lint_on UNUSEDPARAM */

  // Broadcast fields
  localparam V_CMD = 0;
  localparam V_LOAD = 1;
  localparam V_ACC = 2;
  localparam VALID_W = 3;

  localparam F_LAYERS = 0;
  localparam F_COMMIT = F_LAYERS + `KUF_LAYER_W;
  localparam F_FINAL = F_COMMIT + `KUF_LAYER_W;
  localparam F_TIME = F_FINAL + 1;
  localparam F_WEIGHTS = F_TIME + 1;
  localparam F_CODE = F_WEIGHTS + `KUF_CLASS_WEIGHTS_W;
  localparam F_LOAD_LAYER = F_CODE + `KUF_CMD_W;
  localparam F_ACC_OP = F_LOAD_LAYER + `KUF_LAYER_W;
  localparam F_ACC_LAYER = F_ACC_OP + `KUF_ACC_OP_W;
  localparam F_MIN_MODE = F_ACC_LAYER + `KUF_LAYER_W;
  localparam DATA_W = F_MIN_MODE + 1;

  localparam LANE_W = 2 * TILES + DATA_BITS;

  localparam RESP_W = 1 + `KUF_WORD_W + 1 + 3 * PORTS;
  localparam R_WORD = 1;
  localparam R_DOWN_FULL = R_WORD + `KUF_WORD_W;
  localparam R_FAR_VISITED = R_DOWN_FULL + 1;
  localparam R_ROLE_EDGE = R_FAR_VISITED + PORTS;
  localparam R_ROLE_BOUNDARY = R_ROLE_EDGE + PORTS;

  // Weights in the tile frame. The Z graph is rotated onto the array, which
  // swaps the two diagonals, so a Z window swaps slots 0 and 1.
  localparam WEIGHT_W = `KUF_WEIGHT_W;

  wire [WEIGHT_W-1:0] weight_nwse = cfg_weights[`KUF_CLASS_NWSE*WEIGHT_W+:WEIGHT_W];
  wire [WEIGHT_W-1:0] weight_nesw = cfg_weights[`KUF_CLASS_NESW*WEIGHT_W+:WEIGHT_W];
  wire [`KUF_CLASS_WEIGHTS_W-1:0] tile_weights = {
    cfg_weights[`KUF_CLASS_BOUNDARY*WEIGHT_W+:WEIGHT_W],
    cfg_weights[`KUF_CLASS_TIME*WEIGHT_W+:WEIGHT_W],
    cfg_basis ? weight_nwse : weight_nesw,
    cfg_basis ? weight_nesw : weight_nwse
  };

  // Command tree
  wire [TILES*VALID_W-1:0] tile_valid;
  wire [TILES*DATA_W-1:0] tile_data;
  wire [LANE_W-1:0] tile_lane;

  kuf_cmd_tree #(
      .COUNT  (TILES),
      .VALID_W(VALID_W),
      .DATA_W (DATA_W),
      .LANE_W (LANE_W)
  ) u_cmd_tree (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid({acc_valid, load_valid, cmd_valid}),
      .s_data({
        min_mode,
        acc_layer,
        acc_op,
        load_layer,
        cmd_code,
        tile_weights,
        cfg_time_edges,
        cfg_final,
        cfg_commit_layers,
        cfg_layers
      }),
      .s_lane({load_time_erasure, load_erasure, load_defect}),
      .m_valid(tile_valid),
      .m_data(tile_data),
      .m_lane(tile_lane)
  );

  wire [TILES-1:0] lane_defect = tile_lane[TILES-1:0];
  wire [DATA_BITS-1:0] lane_erasure = tile_lane[TILES+:DATA_BITS];
  wire [TILES-1:0] lane_time_erasure = tile_lane[TILES+DATA_BITS+:TILES];

  // Row and column decode
  wire [ROWS-1:0] row_code;
  wire [ROWS-1:0] row_north;
  wire [ROWS-1:0] row_south;
  wire [2*SLOTS-1:0] column_code;
  wire [2*SLOTS-1:0] column_west;
  wire [2*SLOTS-1:0] column_east;
  wire [ROWS+1:0] acc_row;
  wire [SLOTS+1:0] acc_slot;

  kuf_tile_decode #(
      .ROWS (ROWS),
      .SLOTS(SLOTS),
      .DEPTH(LEVELS)
  ) u_decode (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_distance(cfg_distance),
      .acc_tile    (acc_tile),
      .row_code    (row_code),
      .row_north   (row_north),
      .row_south   (row_south),
      .column_code (column_code),
      .column_west (column_west),
      .column_east (column_east),
      .acc_row     (acc_row[ROWS:1]),
      .acc_slot    (acc_slot[SLOTS:1])
  );

  // Rows and slots past the edge are never selected
  assign acc_row[0] = 1'b0;
  assign acc_row[ROWS+1] = 1'b0;
  assign acc_slot[0] = 1'b0;
  assign acc_slot[SLOTS+1] = 1'b0;

  // Tile outputs
  wire [TILES*LINKS-1:0] lo_req;
  wire [TILES*LINKS*MSG_W-1:0] lo_data;
  wire [TILES*LINKS-1:0] lo_ack;
  wire [TILES*LINKS-1:0] li_req;
  wire [TILES*LINKS*MSG_W-1:0] li_data;
  wire [TILES*LINKS-1:0] li_ack;
  wire [TILES*RESP_W-1:0] tile_resp;
  wire [TILES-1:0] tile_min_valid;
  wire [TILES*`KUF_LAYER_W-1:0] tile_min_layer;
  wire [TILES-1:0] tile_tok_valid;
  wire [TILES*`KUF_ID_W-1:0] tile_tok_root;
  wire [TILES-1:0] tile_tok_ready;
  wire [TILES-1:0] tile_cpl_active;
  wire [TILES-1:0] tile_cpl_odd;

  genvar row;
  genvar slot;
  genvar port;

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        localparam TILE = row * SLOTS + slot;
        localparam EVEN = (row % 2 == 0) ? 1 : 0;
        localparam COLUMN = 2 * slot + 1 + EVEN;
        localparam integer ID_VALUE = TILE + 1;
        localparam [`KUF_TILE_W-1:0] ID_BASE = ID_VALUE[`KUF_TILE_W-1:0];

        wire [VALID_W-1:0] valid = tile_valid[TILE*VALID_W+:VALID_W];
        wire [ DATA_W-1:0] data = tile_data[TILE*DATA_W+:DATA_W];
        wire [  LINKS-1:0] erasure;

        // Links and boundary cells per spatial port
        for (port = 0; port < LINKS; port = port + 1) begin : g_port
          localparam NEAR = TILE * LINKS + port;
          localparam DATA_ROW = row - 1 + port / 2;
          localparam DATA_COL = COLUMN - 1 + port % 2;
          localparam PEER_ROW = row - 1 + 2 * (port / 2);
          localparam PEER_SLOT = slot - 1 + EVEN + port % 2;
          localparam PEER_VALID = (PEER_ROW >= 0) && (PEER_ROW < ROWS)
                                  && (PEER_SLOT >= 0) && (PEER_SLOT < SLOTS);
          localparam FAR = (PEER_ROW * SLOTS + PEER_SLOT) * LINKS + (LINKS - 1 - port);

          if (DATA_ROW >= 0 && DATA_ROW < DATA_ROWS) begin : g_erasure
            assign erasure[port] = lane_erasure[DATA_ROW*DATA_COLS+DATA_COL];
          end else begin : g_no_erasure
            assign erasure[port] = 1'b0;
          end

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
            .scan_en           (scan_en),
            .id_base           (ID_BASE),
            .row_code          (row_code[row]),
            .row_north         (row_north[row]),
            .row_south         (row_south[row]),
            .column_code       (column_code[COLUMN-1]),
            .column_west       (column_west[COLUMN-1]),
            .column_east       (column_east[COLUMN-1]),
            .cfg_layers        (data[F_LAYERS+:`KUF_LAYER_W]),
            .cfg_commit_layers (data[F_COMMIT+:`KUF_LAYER_W]),
            .cfg_final         (data[F_FINAL]),
            .cfg_time_edges    (data[F_TIME]),
            .cfg_weights       (data[F_WEIGHTS+:`KUF_CLASS_WEIGHTS_W]),
            .cmd_valid         (valid[V_CMD]),
            .cmd_code          (data[F_CODE+:`KUF_CMD_W]),
            .load_valid        (valid[V_LOAD]),
            .load_layer        (data[F_LOAD_LAYER+:`KUF_LAYER_W]),
            .load_defect       (lane_defect[TILE]),
            .load_erasure      (erasure),
            .load_time_erasure (lane_time_erasure[TILE]),
            .acc_valid         (valid[V_ACC]),
            .acc_op            (data[F_ACC_OP+:`KUF_ACC_OP_W]),
            .acc_layer         (data[F_ACC_LAYER+:`KUF_LAYER_W]),
            .acc_row_north     (acc_row[row]),
            .acc_row_own       (acc_row[row+1]),
            .acc_row_south     (acc_row[row+2]),
            .acc_slot_west     (acc_slot[slot+EVEN]),
            .acc_slot_own      (acc_slot[slot+1]),
            .acc_slot_east     (acc_slot[slot+1+EVEN]),
            .min_mode          (data[F_MIN_MODE]),
            .lo_req            (lo_req[TILE*LINKS+:LINKS]),
            .lo_data           (lo_data[TILE*LINKS*MSG_W+:LINKS*MSG_W]),
            .lo_ack            (lo_ack[TILE*LINKS+:LINKS]),
            .li_req            (li_req[TILE*LINKS+:LINKS]),
            .li_data           (li_data[TILE*LINKS*MSG_W+:LINKS*MSG_W]),
            .li_ack            (li_ack[TILE*LINKS+:LINKS]),
            .resp_valid        (tile_resp[TILE*RESP_W]),
            .resp_word         (tile_resp[TILE*RESP_W+R_WORD+:`KUF_WORD_W]),
            .resp_down_full    (tile_resp[TILE*RESP_W+R_DOWN_FULL]),
            .resp_far_visited  (tile_resp[TILE*RESP_W+R_FAR_VISITED+:PORTS]),
            .resp_role_edge    (tile_resp[TILE*RESP_W+R_ROLE_EDGE+:PORTS]),
            .resp_role_boundary(tile_resp[TILE*RESP_W+R_ROLE_BOUNDARY+:PORTS]),
            .min_valid         (tile_min_valid[TILE]),
            .min_layer         (tile_min_layer[TILE*`KUF_LAYER_W+:`KUF_LAYER_W]),
            .tok_valid         (tile_tok_valid[TILE]),
            .tok_root          (tile_tok_root[TILE*`KUF_ID_W+:`KUF_ID_W]),
            .tok_ready         (tile_tok_ready[TILE]),
            .cpl_active        (tile_cpl_active[TILE]),
            .cpl_odd           (tile_cpl_odd[TILE])
        );
      end
    end
  endgenerate

  // Token tree
  wire [NODES-1:0] token_node_busy;

  kuf_token_tree #(
      .COUNT (TILES),
      .DATA_W(`KUF_ID_W),
      .NODES (NODES)
  ) u_token_tree (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (tile_tok_valid),
      .s_data   (tile_tok_root),
      .s_ready  (tile_tok_ready),
      .m_valid  (token_valid),
      .m_data   (token_root),
      .m_ready  (token_ready),
      .node_busy(token_node_busy)
  );

  // Completion tree
  wire [2*TILES-1:0] cpl_leaf;
  wire [2*NODES-1:0] cpl_node;
  wire [1:0] cpl_root;

  genvar index;

  generate
    for (index = 0; index < TILES; index = index + 1) begin : g_cpl_leaf
      assign cpl_leaf[2*index+:2] = {tile_cpl_odd[index], tile_cpl_active[index]};
    end
    for (index = 0; index < NODES; index = index + 1) begin : g_cpl_node
      assign cpl_node[2*index+:2] = {1'b0, token_node_busy[index]};
    end
  endgenerate

  kuf_or_tree #(
      .COUNT  (TILES),
      .WIDTH  (2),
      .RESET_W(2),
      .NODES  (NODES)
  ) u_cpl_tree (
      .clk   (clk),
      .rst_n (rst_n),
      .s_leaf(cpl_leaf),
      .s_node(cpl_node),
      .m_root(cpl_root)
  );

  assign cpl_active = cpl_root[0];
  assign cpl_odd = cpl_root[1];

  // Access response tree
  wire [RESP_W-1:0] resp_root;

  kuf_or_tree #(
      .COUNT  (TILES),
      .WIDTH  (RESP_W),
      .RESET_W(1),
      .NODES  (NODES)
  ) u_resp_tree (
      .clk   (clk),
      .rst_n (rst_n),
      .s_leaf(tile_resp),
      .s_node({NODES * RESP_W{1'b0}}),
      .m_root(resp_root)
  );

  assign acc_resp_valid = resp_root[0];
  assign acc_resp_word = resp_root[R_WORD+:`KUF_WORD_W];
  assign acc_resp_down_full = resp_root[R_DOWN_FULL];
  assign acc_resp_far_visited = resp_root[R_FAR_VISITED+:PORTS];
  assign acc_resp_role_edge = resp_root[R_ROLE_EDGE+:PORTS];
  assign acc_resp_role_boundary = resp_root[R_ROLE_BOUNDARY+:PORTS];

  // Min tree
  kuf_min_tree #(
      .COUNT  (TILES),
      .KEY_W  (`KUF_LAYER_W),
      .INDEX_W(`KUF_TILE_W)
  ) u_min_tree (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(tile_min_valid),
      .s_key  (tile_min_layer),
      .m_valid(min_valid),
      .m_key  (min_layer),
      .m_index(min_tile)
  );

endmodule
