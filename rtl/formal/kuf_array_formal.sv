// Formal harness of the 3x3x4 tile array
//
// The inputs are free apart from the rules the window manager keeps: a fixed
// configuration whose basis and class weights (1 to 7) may change only with
// a LOAD command, LOAD first with every layer in order, PEEL between a decode
// and the next LOAD, commands only after the completion rule has seen the
// array quiet, contact beats and reads only after PEEL, and never a load and
// an access in the same cycle. Each property is one immediate assertion so
// the prover reads it directly. Its concurrent twin runs in simulation.

`include "kuf_defs.vh"

// The completion lemmas are proved by one task and assumed by the phase tasks
`ifdef KUF_FORMAL_LEMMAS
`define KUF_LEMMA(name, property) assume (property)
`elsif KUF_FORMAL_NO_LEMMAS
`define KUF_LEMMA(name, property) assume (1'b1)
`else
`define KUF_LEMMA(name, property) name : assert (property)
`endif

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
    input wire                             cfg_basis,
    input wire [ `KUF_CLASS_WEIGHTS_W-1:0] cfg_weights,
    input wire                             cmd_valid,
    input wire [           `KUF_CMD_W-1:0] cmd_code,
    input wire                             load_valid,
    input wire [         `KUF_LAYER_W-1:0] load_layer,
    input wire [           ROWS*SLOTS-1:0] load_defect,
    input wire [(ROWS-1)*(2*SLOTS+1)-1:0]  load_erasure,
    input wire [           ROWS*SLOTS-1:0] load_time_erasure,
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
  wire                     acc_resp_down_full;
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
      .cfg_basis             (cfg_basis),
      .cfg_weights           (cfg_weights),
      .cmd_valid             (cmd_valid),
      .cmd_code              (cmd_code),
      .load_valid            (load_valid),
      .load_layer            (load_layer),
      .load_defect           (load_defect),
      .load_erasure          (load_erasure),
      .load_time_erasure     (load_time_erasure),
      .acc_valid             (acc_valid),
      .acc_op                (acc_op),
      .acc_layer             (acc_layer),
      .acc_tile              (acc_tile),
      .acc_resp_valid        (acc_resp_valid),
      .acc_resp_word         (acc_resp_word),
      .acc_resp_down_full    (acc_resp_down_full),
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

  // One clock edge per two solver steps, unless the clock gates were
  // turned into flip-flop enables when the model was read
`ifndef KUF_FORMAL_UNGATED
  kuf_formal_clock u_clock (
      .clk(clk)
  );
`endif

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
      .cfg_basis        (cfg_basis),
      .cfg_weights      (cfg_weights),
      .cmd_valid        (cmd_valid),
      .cmd_code         (cmd_code),
      .load_valid       (load_valid),
      .load_layer       (load_layer),
      .acc_valid        (acc_valid),
      .acc_op           (acc_op),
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

  // Cycles of rest, for the completion proofs and the witness of late activity
  reg [15:0] idle_reg = 16'd0;

  always @(posedge clk) begin
    if (!rst_n || env_event || (token_valid && !token_ready)) begin
      idle_reg <= 16'd0;
    end else if (idle_reg != 16'hffff) begin
      idle_reg <= idle_reg + 1'b1;
    end
  end

`ifdef KUF_FORMAL_COMPLETION
  // Completion at rest
  //
  // idle_reg counts the cycles since the last command, load beat or access
  // and restarts while a token is held, so contact beats count as inputs.
  // The lemmas hold in every reachable state. The GROW measure is kept per
  // tile and never summed, because the solvers do not get through sums over
  // the tiles.
  localparam LEVELS = CPL_DEPTH;
  localparam REST_START = 4;
  localparam IDLE_BOUND = 7;
  localparam PHASE_STEP = 2;
  localparam STILL_TAIL = CPL_DEPTH + 3;
  localparam LINK_MAX = (LINK_SLICES == 0) ? 2 : 7;
  localparam SCAN_WEIGHT = 1 + LINK_MAX * LINKS + 2;
  localparam VERTEX_WEIGHT = SCAN_WEIGHT + 1;
  localparam FLIGHT_MAX = LINK_MAX * LINKS + 2 + 1 + SCAN_WEIGHT;
  localparam GROW_TILE_MAX = 2 * VERTEX_WEIGHT * LAYERS + FLIGHT_MAX;
  localparam [1:0] PHASE_IDLE = 2'd0;
  localparam [1:0] PHASE_MERGE = 2'd1;
  localparam [1:0] PHASE_GROW = 2'd3;
  localparam [1:0] SOURCE_MESSAGE = 2'd2;
  localparam [1:0] SOURCE_SCAN = 2'd3;

  generate
    if (LINK_SLICES > 1) begin : g_slices
      $error("completion measures cover links with at most one retiming slice");
    end
  endgenerate

  function [1:0] phase_of;
    input [`KUF_CMD_W-1:0] code;
    begin
      case (code)
        `KUF_CMD_MERGE: phase_of = PHASE_MERGE;
        `KUF_CMD_GROW: phase_of = PHASE_GROW;
        default: phase_of = PHASE_IDLE;
      endcase
    end
  endfunction

  // Delay stages that a rest of the given length has emptied
  function [LEVELS:0] rest_mask;
    input [15:0] rest;
    input integer stages;
    integer stage;
    begin
      rest_mask = {(LEVELS + 1) {1'b0}};
      for (stage = 1; stage <= stages; stage = stage + 1) if (rest >= stage) rest_mask[stage-1] = 1'b1;
    end
  endfunction

  function [2:0] popcount;
    input [LAYERS-1:0] bits;
    integer index;
    begin
      popcount = 3'd0;
      for (index = 0; index < LAYERS; index = index + 1) popcount = popcount + bits[index];
    end
  endfunction

  // Commands at the ports and as the tiles see them, LEVELS cycles later
  reg [`KUF_CMD_W-1:0] last_cmd_reg = `KUF_CMD_NOP;
  reg [LEVELS+1:1] cmd_delay = {(LEVELS + 1) {1'b0}};
  reg [LEVELS*`KUF_CMD_W-1:0] code_delay;
  reg [LEVELS+1:1] load_delay = {(LEVELS + 1) {1'b0}};
  reg [LEVELS:1] acc_delay = {LEVELS{1'b0}};
  reg [1:0] tile_phase_reg = PHASE_IDLE;
  reg contact_reg = 1'b0;
  reg tile_contact_reg = 1'b0;

  wire [`KUF_CMD_W-1:0] tile_code = code_delay[(LEVELS-1)*`KUF_CMD_W+:`KUF_CMD_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      last_cmd_reg <= `KUF_CMD_NOP;
      cmd_delay <= {(LEVELS + 1) {1'b0}};
      load_delay <= {(LEVELS + 1) {1'b0}};
      acc_delay <= {LEVELS{1'b0}};
      tile_phase_reg <= PHASE_IDLE;
      contact_reg <= 1'b0;
      tile_contact_reg <= 1'b0;
    end else begin
      if (cmd_valid) last_cmd_reg <= cmd_code;
      if (cmd_valid && cmd_code == `KUF_CMD_PEEL) contact_reg <= 1'b1;
      if (cmd_valid && cmd_code == `KUF_CMD_LOAD) contact_reg <= 1'b0;
      cmd_delay <= {cmd_delay[LEVELS:1], cmd_valid};
      load_delay <= {load_delay[LEVELS:1], load_valid};
      acc_delay <= {acc_delay, acc_valid};
      if (cmd_delay[LEVELS]) tile_phase_reg <= phase_of(tile_code);
      if (cmd_delay[LEVELS] && tile_code == `KUF_CMD_PEEL) tile_contact_reg <= 1'b1;
      if (cmd_delay[LEVELS] && tile_code == `KUF_CMD_LOAD) tile_contact_reg <= 1'b0;
    end
    code_delay <= {code_delay, cmd_code};
  end

  genvar stage;
  generate
    for (stage = 1; stage <= LEVELS; stage = stage + 1) begin : g_stage
      always @(posedge clk) begin
        if (rst_n && cmd_delay[stage])
          `KUF_LEMMA(a_code_delay, code_delay[(stage-1)*`KUF_CMD_W+:`KUF_CMD_W] == last_cmd_reg);
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst_n) begin
      if (!(|cmd_delay[LEVELS:1])) `KUF_LEMMA(a_phase_follows, tile_phase_reg == phase_of(last_cmd_reg));
      if (!(|cmd_delay[LEVELS:1])) `KUF_LEMMA(a_contact_follows, tile_contact_reg == contact_reg);
      if (last_cmd_reg == `KUF_CMD_LOAD || last_cmd_reg == `KUF_CMD_PEEL)
        `KUF_LEMMA(a_contact_cmd, contact_reg == (last_cmd_reg == `KUF_CMD_PEEL));
      if (u_rules.loading_reg) `KUF_LEMMA(a_loading, last_cmd_reg == `KUF_CMD_LOAD);
      if (!u_rules.loaded_reg) `KUF_LEMMA(a_unloaded, last_cmd_reg == `KUF_CMD_NOP);
      `KUF_LEMMA(a_known_cmd, last_cmd_reg <= `KUF_CMD_PEEL);
      `KUF_LEMMA(a_peeled, u_rules.peeled_reg == (last_cmd_reg == `KUF_CMD_PEEL));
      `KUF_LEMMA(a_rest_clears, (cmd_delay & ~rest_mask(idle_reg, LEVELS + 1)) == cmd_delay &&
          (load_delay & ~rest_mask(idle_reg, LEVELS + 1)) == load_delay &&
          (acc_delay & ~rest_mask(idle_reg, LEVELS)) == acc_delay);
    end
  end

  // Token tree
  wire tokens_empty = ~|dut.token_node_busy;

  genvar level;
  genvar node;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_token_level
      for (node = 0; node < node_count(TILES, level); node = node + 1) begin : g_token_node
        always @(posedge clk) begin
          if (rst_n) `KUF_LEMMA(a_token_count, dut.u_token_tree.g_level[level].g_node[node].count_reg <= 2'd2);
        end
      end
    end
  endgenerate

  // Tiles
  wire [TILES-1:0] tile_transport;
  wire [TILES-1:0] tile_job;
  wire [TILES-1:0] tile_r1;
  wire [TILES-1:0] tile_work;
  wire [TILES-1:0] tile_grow_fell;

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_cpl_row
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_cpl_slot
        localparam TILE = row * SLOTS + slot;
        localparam EVEN = (row % 2 == 0) ? 1 : 0;

        wire [1:0] phase = dut.g_row[row].g_slot[slot].u_tile.phase_reg;
        wire r1_valid = dut.g_row[row].g_slot[slot].u_tile.r1_valid_reg;
        wire [1:0] r1_source = dut.g_row[row].g_slot[slot].u_tile.r1_source_reg;
        wire [1:0] r1_kind = dut.g_row[row].g_slot[slot].u_tile.r1_kind_reg;
        wire [`KUF_LAYER_W-1:0] r1_layer = dut.g_row[row].g_slot[slot].u_tile.r1_layer_reg;
        wire [2:0] r1_port = dut.g_row[row].g_slot[slot].u_tile.r1_port_reg;
        wire [LINKS-1:0] lo_req = dut.g_row[row].g_slot[slot].u_tile.lo_req_reg;
        wire [LINKS-1:0] lo_ack = dut.g_row[row].g_slot[slot].u_tile.lo_ack;
        wire [LINKS-1:0] li_req = dut.g_row[row].g_slot[slot].u_tile.li_req;
        wire [LINKS-1:0] li_ack = dut.g_row[row].g_slot[slot].u_tile.li_ack_reg;
        wire push_up = dut.g_row[row].g_slot[slot].u_tile.push_up_reg;
        wire push_down = dut.g_row[row].g_slot[slot].u_tile.push_down_reg;
        wire tok_valid = dut.g_row[row].g_slot[slot].u_tile.tok_valid_reg;
        wire msg_kind = dut.g_row[row].g_slot[slot].u_tile.msg_kind_reg;
        wire [LAYERS-1:0] busy = dut.g_row[row].g_slot[slot].u_tile.busy_col;
        wire [LAYERS-1:0] parity = dut.g_row[row].g_slot[slot].u_tile.parity_col;
        wire [`KUF_LAYER_W-1:0] layers = dut.g_row[row].g_slot[slot].u_tile.cfg_layers;
        wire take_scan = dut.g_row[row].g_slot[slot].u_tile.u_select.take_scan;
        wire [`KUF_LAYER_W-1:0] pick_layer = dut.g_row[row].g_slot[slot].u_tile.u_select.search_layer;
        wire [`KUF_PORTS-1:0] send = dut.g_row[row].g_slot[slot].u_tile.u_update.send;
        wire [LAYERS-1:0] in_window;

        genvar layer_index;
        for (layer_index = 0; layer_index < LAYERS; layer_index = layer_index + 1) begin : g_window
          assign in_window[layer_index] = layer_index < layers;
        end

        wire [`KUF_ACC_OP_W-1:0] tile_op = dut.g_row[row].g_slot[slot].u_tile.acc_op;
        wire tile_load = dut.tile_valid[TILE*3+1];
        wire tile_read = dut.tile_valid[TILE*3+2] && (tile_op == `KUF_ACC_READ || tile_op == `KUF_ACC_READ_MARK);
        wire r1_scan = r1_valid && r1_source == SOURCE_SCAN;
        wire r1_message = r1_valid && r1_source == SOURCE_MESSAGE;
        wire outputs_clear = ~|lo_req && ~|lo_ack && !push_up && !push_down && !tok_valid;
        wire phase_kind = (phase == PHASE_GROW) ? `KUF_KIND_ODD : `KUF_KIND_ROOT;

        assign tile_transport[TILE] = |lo_req || |lo_ack || |li_req || |li_ack || push_up ||
            push_down || tok_valid;
        assign tile_job[TILE] = r1_scan || r1_message;
        assign tile_r1[TILE] = r1_valid;
        assign tile_work[TILE] = (phase == PHASE_GROW) ? |(parity & ~busy & in_window) :
            (phase != PHASE_IDLE) && |(busy & in_window);

        always @(posedge clk) begin
          if (rst_n) begin
            `KUF_LEMMA(a_phase, phase == tile_phase_reg);
            `KUF_LEMMA(a_contact, dut.g_row[row].g_slot[slot].u_tile.contact_pass_reg == tile_contact_reg);
            `KUF_LEMMA(a_tile_inputs, dut.tile_valid[TILE*3+:3] ==
                {acc_delay[LEVELS], load_delay[LEVELS], cmd_delay[LEVELS]});
            if (past_valid) `KUF_LEMMA(a_layers, layers == cfg_layers);
            if (idle_reg >= 3 && r1_valid) `KUF_LEMMA(a_rest_jobs, r1_message || r1_scan);
            if (r1_scan) `KUF_LEMMA(a_scan_alone, outputs_clear);
            if (r1_scan && !cmd_delay[LEVELS+1]) `KUF_LEMMA(a_scan_kind, r1_kind == phase);
            if (phase != PHASE_IDLE && (|lo_req || push_up || push_down))
              `KUF_LEMMA(a_message_kind, msg_kind == phase_kind);
            if (phase != PHASE_IDLE && r1_message) `KUF_LEMMA(a_job_kind, r1_kind == {1'b0, phase_kind});
            if (phase != PHASE_MERGE) `KUF_LEMMA(a_no_token, !tok_valid);
            if (tile_load || tile_read) `KUF_LEMMA(a_idle_inputs, phase == PHASE_IDLE);
            if (phase == PHASE_IDLE)
              `KUF_LEMMA(a_idle_still, !tile_transport[TILE] && !r1_message && (!r1_scan || load_delay[LEVELS+1]));
          end
        end

        // Tile measure. A link message weighs LINK_MAX when it is sent and
        // one less in each later handshake state, and the state after the
        // receiver takes it also stands for the job it gives the receiver. A
        // time push and any other job in stage 1 weigh 1, a scan in stage 1
        // also what it sends, and a scan picked in stage 0 the most a scan
        // can send.
        wire [4*LINKS-1:0] link_weight;
        reg [LAYERS-1:0] scanned;
        reg [7:0] flight;
        integer index;

        for (port = 0; port < LINKS; port = port + 1) begin : g_port
          localparam PEER_ROW = row - 1 + 2 * (port / 2);
          localparam PEER_SLOT = slot - 1 + EVEN + port % 2;
          localparam PEER_VALID = (PEER_ROW >= 0) && (PEER_ROW < ROWS) && (PEER_SLOT >= 0) &&
              (PEER_SLOT < SLOTS);
          localparam FAR = PEER_VALID ? (PEER_ROW * SLOTS + PEER_SLOT) * LINKS + (LINKS - 1 - port) : 0;

          if (LINK_SLICES == 0 || !PEER_VALID) begin : g_direct
            assign link_weight[port*4+:4] = lo_req[port] ? (lo_ack[port] ? 4'd1 : 4'd2) :
                (lo_ack[port] ? 4'd1 : 4'd0);
          end else begin : g_slice
            // Sender request, slice request, receiver acknowledge, slice acknowledge
            wire [3:0] state = {lo_req[port], dut.li_req[FAR], dut.li_ack[FAR], lo_ack[port]};

            assign link_weight[port*4+:4] = (state == 4'b1000) ? 4'd7 : (state == 4'b1100) ? 4'd6 :
                (state == 4'b1110) ? 4'd5 : (state == 4'b1111) ? 4'd4 : (state == 4'b0111) ? 4'd3 :
                (state == 4'b0011) ? 4'd2 : (state == 4'b0001) ? 4'd1 : (state == 4'b0000) ? 4'd0 : 4'd7;

            always @(posedge clk) begin
              if (rst_n) `KUF_LEMMA(a_slice_state, state == 4'b0000 || state == 4'b1000 ||
                  state == 4'b1100 || state == 4'b1110 || state == 4'b1111 || state == 4'b0111 ||
                  state == 4'b0011 || state == 4'b0001);
            end
          end
        end

        always @* begin
          scanned = {LAYERS{1'b0}};
          flight = 8'd0;
          for (index = 0; index < LAYERS; index = index + 1)
            if ((take_scan && pick_layer == index) || (r1_scan && r1_layer == index)) scanned[index] = 1'b1;
          for (index = 0; index < LINKS; index = index + 1) flight = flight + link_weight[index*4+:4];
          flight = flight + push_up + push_down;
          if (r1_valid && !(r1_message && r1_port < LINKS)) flight = flight + 1;
          if (r1_scan) flight = flight + LINK_MAX * popcount(send[LINKS-1:0]) + send[`KUF_PORT_UP] +
              send[`KUF_PORT_DOWN];
          if (take_scan) flight = flight + SCAN_WEIGHT;
        end

        // GROW measure. A vertex that is neither odd nor busy can still turn
        // odd and then be scanned, so it weighs twice VERTEX_WEIGHT, and an
        // odd vertex that is not yet busy or scanned weighs it once.
        wire [9:0] grow_measure = flight + VERTEX_WEIGHT * (popcount(~busy & in_window & ~scanned) +
            popcount(~parity & ~busy & in_window));
        reg [9:0] grow_past = 10'd0;

        always @(posedge clk) begin
          grow_past <= grow_measure;
        end

        assign tile_grow_fell[TILE] = grow_measure < grow_past;

`ifdef KUF_FORMAL_CPL_GROW
        always @(posedge clk) begin
          if (rst_n && idle_reg >= REST_START && tile_phase_reg == PHASE_GROW) begin
            a_grow_bounded : assert (grow_measure <= GROW_TILE_MAX);
            if (idle_reg > REST_START) a_grow_shrinks : assert (grow_measure <= grow_past);
          end
        end
`endif
      end
    end
  endgenerate

  wire array_still = !(|tile_transport) && !(|tile_r1) && !(|tile_work) && tokens_empty;

  // Commands and phases reach a quiet array
  always @(posedge clk) begin
    if (rst_n) begin
      if (phase_over) `KUF_LEMMA(a_over_quiet, !(|tile_transport) && !(|tile_job) && !(|tile_work) && tokens_empty);
      if (cmd_delay[LEVELS])
        `KUF_LEMMA(a_command_quiet, !(|tile_transport) && !(|tile_job) && !(|tile_work) && tokens_empty);
      if (tile_phase_reg != PHASE_MERGE) `KUF_LEMMA(a_tokens_merge, tokens_empty);
    end
  end

`ifdef KUF_FORMAL_CPL_IDLE
  always @(posedge clk) begin
    if (rst_n && tile_phase_reg == PHASE_IDLE && idle_reg >= IDLE_BOUND) a_idle_done : assert (!cpl_active);
  end
`endif

`ifdef KUF_FORMAL_CPL_GROW
  kuf_formal_budget #(
      .STEP (PHASE_STEP),
      .START(REST_START),
      .TAIL (STILL_TAIL)
  ) u_grow (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_phase   (tile_phase_reg == PHASE_GROW),
      .rest       (idle_reg),
      .fell       (|tile_grow_fell),
      .still      (array_still),
      .root_active(cpl_active)
  );
`endif

  // Witnesses that the bounds are reached, run as proofs that must fail
`ifdef KUF_FORMAL_REACH_CPL_IDLE
  always @(posedge clk) begin
    if (rst_n && tile_phase_reg == PHASE_IDLE && idle_reg == IDLE_BOUND - 1) r_idle_late : assert (!cpl_active);
  end
`endif

`ifdef KUF_FORMAL_REACH_CPL_GROW
  always @(posedge clk) begin
    if (rst_n && tile_phase_reg == PHASE_GROW && idle_reg >= REST_START)
      r_grow_late : assert (!(!array_still && idle_reg >= `KUF_FORMAL_REACH_CPL_GROW));
  end
`endif

`ifdef KUF_FORMAL_REACH_CPL_STEP
  // A stall needs a MERGE that fills edges before the GROW, which is too deep
  // for the full input space, so this witness runs on one layer without time
  // edges or accesses and with every token taken at once.
  always @* begin
    assume (cfg_layers == 1 && !cfg_time_edges && !acc_valid && token_ready);
  end

  always @(posedge clk) begin
    if (rst_n && tile_phase_reg == PHASE_GROW && idle_reg >= REST_START)
      r_grow_stall : assert (!(u_grow.stall_reg == PHASE_STEP - 1 && idle_reg >= `KUF_FORMAL_REACH_CPL_STEP));
  end
`endif
`endif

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

  wire unused = &{1'b0, acc_resp_valid, acc_resp_word, acc_resp_down_full, acc_resp_far_visited,
      acc_resp_role_edge, acc_resp_role_boundary, min_valid, min_layer, min_tile, token_root,
      cpl_odd, min_mode};

endmodule
