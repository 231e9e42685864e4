// Formal harness of the 3x3x4 tile array
//
// The inputs are free apart from the rules the window manager keeps: a fixed
// configuration, LOAD first with every layer in order, PEEL between a decode
// and the next LOAD, commands only after the completion rule has seen the
// array quiet, and never a load and an access in the same cycle. Each
// property is one immediate assertion so the prover reads it directly. Its
// concurrent twin runs in simulation.

`include "kuf_defs.vh"

module kuf_array_formal #(
    parameter ROWS        = 3,
    parameter SLOTS       = 3,
    parameter LAYERS      = 4,
    parameter LINK_SLICES = 0
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire [          `KUF_DIST_W-1:0] cfg_distance,
    input wire [         `KUF_LAYER_W-1:0] cfg_layers,
    input wire [         `KUF_LAYER_W-1:0] cfg_commit_layers,
    input wire                             cfg_final,
    input wire                             cfg_time_edges,
    input wire                             cmd_valid,
    input wire [           `KUF_CMD_W-1:0] cmd_code,
    input wire                             load_valid,
    input wire [         `KUF_LAYER_W-1:0] load_layer,
    input wire [           ROWS*SLOTS-1:0] load_defect,
    input wire [(ROWS-1)*(2*SLOTS+1)-1:0]  load_erasure,
    input wire                             acc_valid,
    input wire [        `KUF_ACC_OP_W-1:0] acc_op,
    input wire [         `KUF_LAYER_W-1:0] acc_layer,
    input wire [          `KUF_TILE_W-1:0] acc_tile,
    input wire                             min_mode,
    input wire                             token_ready
);

  localparam TILES = ROWS * SLOTS;
  localparam LINKS = `KUF_LINKS;
  localparam MSG_W = `KUF_MSG_W;
  localparam WORD_W = `KUF_WORD_W;
  localparam ID_W = `KUF_ID_W;

  wire                     acc_resp_valid;
  wire [       WORD_W-1:0] acc_resp_word;
  wire [   `KUF_PORTS-1:0] acc_resp_far_half;
  wire [   `KUF_PORTS-1:0] acc_resp_far_visited;
  wire [   `KUF_PORTS-1:0] acc_resp_role_edge;
  wire [   `KUF_PORTS-1:0] acc_resp_role_boundary;
  wire                     min_valid;
  wire [ `KUF_LAYER_W-1:0] min_layer;
  wire [  `KUF_TILE_W-1:0] min_tile;
  wire                     token_valid;
  wire [         ID_W-1:0] token_root;
  wire                     cpl_active;
  wire                     cpl_odd;

  kuf_tile_array #(
      .ROWS       (ROWS),
      .SLOTS      (SLOTS),
      .LAYERS     (LAYERS),
      .LINK_SLICES(LINK_SLICES)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .scan_en               (1'b0),
      .cfg_distance          (cfg_distance),
      .cfg_layers            (cfg_layers),
      .cfg_commit_layers     (cfg_commit_layers),
      .cfg_final             (cfg_final),
      .cfg_time_edges        (cfg_time_edges),
      .cmd_valid             (cmd_valid),
      .cmd_code              (cmd_code),
      .load_valid            (load_valid),
      .load_layer            (load_layer),
      .load_defect           (load_defect),
      .load_erasure          (load_erasure),
      .acc_valid             (acc_valid),
      .acc_op                (acc_op),
      .acc_layer             (acc_layer),
      .acc_tile              (acc_tile),
      .acc_resp_valid        (acc_resp_valid),
      .acc_resp_word         (acc_resp_word),
      .acc_resp_far_half     (acc_resp_far_half),
      .acc_resp_far_visited  (acc_resp_far_visited),
      .acc_resp_role_edge    (acc_resp_role_edge),
      .acc_resp_role_boundary(acc_resp_role_boundary),
      .min_mode              (min_mode),
      .min_valid             (min_valid),
      .min_layer             (min_layer),
      .min_tile              (min_tile),
      .token_valid           (token_valid),
      .token_root            (token_root),
      .token_ready           (token_ready),
      .cpl_active            (cpl_active),
      .cpl_odd               (cpl_odd)
  );

  // Depths as the array computes them
  `include "kuf_tree.vh"

  localparam CPL_DEPTH = tree_levels(TILES);
  localparam SETTLE = tree_levels(TILES) + `KUF_TILE_PIPE_DEPTH + CPL_DEPTH;

  // One clock edge per two solver steps
  kuf_formal_clock u_clock (
      .clk(clk)
  );

  // A phase is over once the completion rule has seen the array quiet
  reg [15:0] since_reg = 16'd0;
  reg [15:0] quiet_reg = 16'd0;

  wire env_event = cmd_valid || load_valid || acc_valid;
  wire phase_over = since_reg >= SETTLE && quiet_reg >= CPL_DEPTH;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_reg <= 16'd0;
      quiet_reg <= 16'd0;
    end else begin
      since_reg <= env_event ? 16'd0 : (since_reg >= SETTLE ? since_reg : since_reg + 1'b1);
      quiet_reg <= (cpl_active || token_valid) ? 16'd0 :
          (quiet_reg >= CPL_DEPTH ? quiet_reg : quiet_reg + 1'b1);
    end
  end

  // Window manager rules, with reset and configuration
  wire past_valid;

  kuf_formal_rules #(
      .LAYERS(LAYERS),
      .TILES (ROWS * SLOTS)
  ) u_rules (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_distance     (cfg_distance),
      .cfg_layers       (cfg_layers),
      .cfg_commit_layers(cfg_commit_layers),
      .cfg_final        (cfg_final),
      .cfg_time_edges   (cfg_time_edges),
      .cmd_valid        (cmd_valid),
      .cmd_code         (cmd_code),
      .load_valid       (load_valid),
      .load_layer       (load_layer),
      .acc_valid        (acc_valid),
      .acc_layer        (acc_layer),
      .acc_tile         (acc_tile),
      .phase_over       (phase_over),
      .past_valid       (past_valid)
  );

  // Link handshake at every tile port
  reg [TILES*LINKS-1:0] lo_req_past;
  reg [TILES*LINKS-1:0] lo_ack_past;
  reg [TILES*LINKS*MSG_W-1:0] lo_data_past;
  reg [TILES*LINKS-1:0] li_req_past;
  reg [TILES*LINKS-1:0] li_ack_past;
  reg [TILES*LINKS*MSG_W-1:0] li_data_past;

  always @(posedge clk) begin
    lo_req_past <= dut.lo_req;
    lo_ack_past <= dut.lo_ack;
    lo_data_past <= dut.lo_data;
    li_req_past <= dut.li_req;
    li_ack_past <= dut.li_ack;
    li_data_past <= dut.li_data;
  end

  genvar port;
  generate
    for (port = 0; port < TILES * LINKS; port = port + 1) begin : g_port
`ifdef KUF_FORMAL_HANDSHAKE
      always @(posedge clk) begin
        if (past_valid && rst_n) begin
          // Sender: data held until acknowledged, req rises on a low ack and falls after a high one
          if (lo_req_past[port] && !lo_ack_past[port])
            a_data_stable : assert (dut.lo_data[port*MSG_W+:MSG_W] == lo_data_past[port*MSG_W+:MSG_W]);
          if (!lo_req_past[port] && dut.lo_req[port])
            a_req_rise : assert (!lo_ack_past[port]);
          if (lo_req_past[port] && !dut.lo_req[port])
            a_req_fall : assert (lo_ack_past[port]);

          if (!lo_ack_past[port] && dut.lo_ack[port])
            a_out_ack_rise : assert (lo_req_past[port]);
          if (lo_ack_past[port] && !dut.lo_ack[port])
            a_out_ack_fall : assert (!lo_req_past[port]);

          // Receiver: the same order and data rule seen at the input port
          if (li_req_past[port] && !li_ack_past[port])
            a_in_data_stable : assert (dut.li_data[port*MSG_W+:MSG_W] == li_data_past[port*MSG_W+:MSG_W]);
          if (!li_req_past[port] && dut.li_req[port])
            a_in_req_rise : assert (!li_ack_past[port]);
          if (li_req_past[port] && !dut.li_req[port])
            a_in_req_fall : assert (li_ack_past[port]);
          if (!li_ack_past[port] && dut.li_ack[port])
            a_ack_rise : assert (li_req_past[port]);
          if (li_ack_past[port] && !dut.li_ack[port])
            a_ack_fall : assert (!li_req_past[port]);
        end
      end
`endif
    end
  endgenerate

  // Root monotonicity between loads
  genvar row;
  genvar slot;
  genvar layer;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        for (layer = 0; layer < LAYERS; layer = layer + 1) begin : g_layer
          wire [ID_W-1:0] root =
              dut.g_row[row].g_slot[slot].u_tile.store_flat[layer*WORD_W+`KUF_W_ROOT_LSB+:ID_W];
          wire load_write = dut.g_row[row].g_slot[slot].u_tile.layer_write[layer]
              && dut.g_row[row].g_slot[slot].u_tile.r1_source_reg == 2'd0;
          reg [ID_W-1:0] root_before;
          reg loaded_before;

          always @(posedge clk) begin
            root_before <= root;
            loaded_before <= load_write;
          end

`ifdef KUF_FORMAL_ROOT
          always @(posedge clk) begin
            if (past_valid && rst_n && !loaded_before) begin
              a_root_monotonic : assert (root <= root_before);
            end
          end
`endif
        end
      end
    end
  endgenerate

  // Completion tree: CPL_DEPTH cycles with every tile and token-tree node
  // quiet give a quiet root, and an active tile always reaches the root
  reg [3:0] calm_reg = 4'd0;
  reg [CPL_DEPTH:1] tile_active_delay = {CPL_DEPTH{1'b0}};
  wire parts_active = (|dut.tile_cpl_active) || (|dut.token_node_busy);

  always @(posedge clk) begin
    if (!rst_n || parts_active) begin
      calm_reg <= 4'd0;
    end else if (calm_reg < CPL_DEPTH) begin
      calm_reg <= calm_reg + 1'b1;
    end
    tile_active_delay <= {tile_active_delay, rst_n && (|dut.tile_cpl_active)};
  end

`ifdef KUF_FORMAL_COMPLETION_TREE
  always @(posedge clk) begin
    if (rst_n && calm_reg >= CPL_DEPTH) begin
      a_tree_quiet : assert (!cpl_active);
    end
    if (rst_n && tile_active_delay[CPL_DEPTH]) begin
      a_tree_active : assert (cpl_active);
    end
  end
`endif

  // Quiet inputs, for the reachability witness of late activity
  reg [15:0] idle_reg = 16'd0;

  always @(posedge clk) begin
    if (!rst_n || env_event || (token_valid && !token_ready)) begin
      idle_reg <= 16'd0;
    end else if (idle_reg != 16'hffff) begin
      idle_reg <= idle_reg + 1'b1;
    end
  end

  // Reachability witnesses, run as proofs that must fail
`ifdef KUF_FORMAL_REACH_MESSAGE
  always @(posedge clk) begin
    if (rst_n) begin
      r_message : assert (!(dut.lo_req[2] && dut.lo_ack[2]));
    end
  end
`endif

`ifdef KUF_FORMAL_REACH_ROOT
  always @(posedge clk) begin
    if (past_valid && rst_n && !g_row[1].g_slot[0].g_layer[0].loaded_before) begin
      r_root : assert (!(g_row[1].g_slot[0].g_layer[0].root < g_row[1].g_slot[0].g_layer[0].root_before));
    end
  end
`endif

`ifdef KUF_FORMAL_REACH_COMPLETION
  always @(posedge clk) begin
    if (rst_n && idle_reg >= 8) begin
      r_completion : assert (!cpl_active);
    end
  end
`endif

  wire unused = &{1'b0, acc_resp_valid, acc_resp_word, acc_resp_far_half, acc_resp_far_visited,
      acc_resp_role_edge, acc_resp_role_boundary, min_valid, min_layer, min_tile, token_root,
      cpl_odd, min_mode};

endmodule
