// Tile array checker

`include "kuf_defs.vh"

module kuf_array_checker #(
    parameter ROWS        = `KUF_ROWS,
    parameter SLOTS       = `KUF_SLOTS,
    parameter LEVELS      = 4,
    parameter NODES       = 49,
    parameter RESP_W      = 44,
    parameter R_WORD      = 1,
    parameter R_DOWN_FULL = 25,
    parameter R_ROLE_EDGE = 32,
    parameter R_ROLE_BOUNDARY = 38,
    parameter ACC_LATENCY = 10,
    parameter ACC_DEPTH   = 4,
    parameter CPL_DEPTH   = 4,
    parameter MIN_DEPTH   = 4,
    parameter LAYERS      = `KUF_LAYERS,
    parameter LINK_SLICES = 0
) (
    input logic clk,
    input logic rst_n,

    input logic                     cmd_valid,
    input logic [   `KUF_CMD_W-1:0] cmd_code,
    input logic [ `KUF_LAYER_W-1:0] cfg_layers,
    input logic [ `KUF_LAYER_W-1:0] cfg_commit_layers,
    input logic                     cfg_final,
    input logic                     cfg_time_edges,
    input logic                     cfg_basis,
    input logic [`KUF_CLASS_WEIGHTS_W-1:0] cfg_weights,
    input logic                     load_valid,
    input logic [ `KUF_LAYER_W-1:0] load_layer,
    input logic [(ROWS-1)*(2*SLOTS+1)-1:0] load_erasure,
    input logic [         ROWS*SLOTS-1:0] load_time_erasure,
    input logic                     acc_valid,
    input logic [`KUF_ACC_OP_W-1:0] acc_op,
    input logic [ `KUF_LAYER_W-1:0] acc_layer,
    input logic [  `KUF_TILE_W-1:0] acc_tile,
    input logic                     acc_resp_valid,
    input logic                     token_valid,
    input logic                     token_ready,
    input logic                     min_valid,
    input logic [ `KUF_LAYER_W-1:0] min_layer,
    input logic [  `KUF_TILE_W-1:0] min_tile,
    input logic                     cpl_active,
    input logic                     cpl_odd,

    input logic [ROWS*SLOTS*RESP_W-1:0]        tile_resp,
    input logic [             RESP_W-1:0]      resp_root,
    input logic [         ROWS*SLOTS-1:0]      tile_min_valid,
    input logic [ROWS*SLOTS*`KUF_LAYER_W-1:0]  tile_min_layer,
    input logic [         ROWS*SLOTS-1:0]      tile_cpl_active,
    input logic [         ROWS*SLOTS-1:0]      tile_cpl_odd,
    input logic [         ROWS*SLOTS-1:0]      tile_tok_valid,
    input logic [         ROWS*SLOTS-1:0]      tile_tok_ready,
    input logic [ROWS*SLOTS*`KUF_ID_W-1:0]     tile_tok_root,
    input logic [          `KUF_ID_W-1:0]      token_root,
    input logic [              NODES-1:0]      token_node_busy,
    input logic [ROWS*SLOTS*`KUF_LINKS-1:0]    lo_req,
    input logic [ROWS*SLOTS*`KUF_LINKS*`KUF_MSG_W-1:0] lo_data,
    input logic [ROWS*SLOTS*`KUF_LINKS-1:0]    lo_ack,
    input logic [ROWS*SLOTS*`KUF_LINKS-1:0]    li_req,
    input logic [ROWS*SLOTS*`KUF_LINKS*`KUF_MSG_W-1:0] li_data,
    input logic [ROWS*SLOTS*`KUF_LINKS-1:0]    li_ack
);

  localparam TILES = ROWS * SLOTS;
  localparam LINKS = `KUF_LINKS;
  localparam WARM = ACC_LATENCY + CPL_DEPTH + MIN_DEPTH + 2;

`include "kuf_tree.vh"

  // Cycles since reset
  int unsigned age;
  always_ff @(posedge clk) begin
    if (!rst_n) age <= 0;
    else if (age < WARM) age <= age + 1;
  end
  wire warm = (age >= WARM);

  // Read responses at the fixed latency only
  logic [ACC_LATENCY-1:0] read_pipe;
  wire is_read = acc_valid && (acc_op == `KUF_ACC_READ || acc_op == `KUF_ACC_READ_MARK);
  always_ff @(posedge clk) begin
    if (!rst_n) read_pipe <= '0;
    else read_pipe <= {read_pipe[ACC_LATENCY-2:0], is_read};
  end

  a_resp_latency :
  assert property (@(posedge clk) disable iff (!rst_n) acc_resp_valid == read_pipe[ACC_LATENCY-1]);

  a_resp_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) warm && !acc_resp_valid |-> resp_root == '0);

  // Response tree is the OR of the tile responses
  logic [RESP_W-1:0] resp_or;
  always_comb begin
    resp_or = '0;
    for (int tile = 0; tile < TILES; tile++) resp_or |= tile_resp[tile*RESP_W+:RESP_W];
  end

  a_resp_tree :
  assert property (@(posedge clk) disable iff (!rst_n) warm |-> resp_root == $past(resp_or, ACC_DEPTH));

  // Min tree against a flat search
  logic flat_valid;
  logic [`KUF_LAYER_W-1:0] flat_layer;
  logic [`KUF_TILE_W-1:0] flat_tile;
  always_comb begin
    flat_valid = 1'b0;
    flat_layer = '0;
    flat_tile = '0;
    for (int tile = 0; tile < TILES; tile++) begin
      if (tile_min_valid[tile]
          && (!flat_valid || tile_min_layer[tile*`KUF_LAYER_W+:`KUF_LAYER_W] < flat_layer)) begin
        flat_valid = 1'b1;
        flat_layer = tile_min_layer[tile*`KUF_LAYER_W+:`KUF_LAYER_W];
        flat_tile = tile[`KUF_TILE_W-1:0];
      end
    end
  end

  a_min_valid :
  assert property (@(posedge clk) disable iff (!rst_n) warm |-> min_valid == $past(flat_valid, MIN_DEPTH));

  a_min_choice :
  assert property (@(posedge clk) disable iff (!rst_n)
      warm && min_valid |-> min_layer == $past(flat_layer, MIN_DEPTH) && min_tile == $past(flat_tile, MIN_DEPTH));

  // Completion root: every tile flag and token-tree node arrives, nothing else
  logic [LEVELS:1] level_busy;
  always_comb begin
    for (int level = 1; level <= LEVELS; level++) begin
      level_busy[level] = 1'b0;
      for (int node = 0; node < node_count(TILES, level); node++)
        level_busy[level] |= token_node_busy[node_offset(TILES, level)+node];
    end
  end

  // Delay each level by its distance to the root
  logic [LEVELS:1] busy_seen;
  logic [CPL_DEPTH:1] tile_delay;
  genvar level;
  generate
    for (level = 1; level <= LEVELS; level++) begin : g_level
      localparam int DELAY = CPL_DEPTH - level + 1;
      logic [DELAY:1] busy_delay;
      always_ff @(posedge clk) begin
        busy_delay[1] <= level_busy[level];
        for (int step = 2; step <= DELAY; step++) busy_delay[step] <= busy_delay[step-1];
      end
      assign busy_seen[level] = busy_delay[DELAY];

      a_token_counted :
      assert property (@(posedge clk) disable iff (!rst_n) warm && busy_seen[level] |-> cpl_active);
    end
  endgenerate

  always_ff @(posedge clk) begin
    tile_delay[1] <= |tile_cpl_active;
    for (int step = 2; step <= CPL_DEPTH; step++) tile_delay[step] <= tile_delay[step-1];
  end
  wire tile_seen = tile_delay[CPL_DEPTH];

  a_tile_counted :
  assert property (@(posedge clk) disable iff (!rst_n) warm && tile_seen |-> cpl_active);

  a_no_false_active :
  assert property (@(posedge clk) disable iff (!rst_n) warm && cpl_active |-> tile_seen || (|busy_seen));

  a_odd_tree :
  assert property (@(posedge clk) disable iff (!rst_n) warm |-> cpl_odd == $past(|tile_cpl_odd, CPL_DEPTH));

  // A token handed between holders keeps the root active without a gap
  a_token_root_counted :
  assert property (@(posedge clk) disable iff (!rst_n) warm && token_valid |=> cpl_active);

  // Token conservation: every token taken from a tile leaves the root once
  int in_flight_count;
  longint unsigned in_flight_sum;
  int taken_count;
  longint unsigned taken_sum;
  always_comb begin
    taken_count = 0;
    taken_sum = 0;
    for (int tile = 0; tile < TILES; tile++) begin
      if (tile_tok_valid[tile] && tile_tok_ready[tile]) begin
        taken_count += 1;
        taken_sum += 64'(tile_tok_root[tile*`KUF_ID_W+:`KUF_ID_W]) + 1;
      end
    end
  end

  wire delivered = token_valid && token_ready;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_count <= 0;
      in_flight_sum <= 0;
    end else begin
      in_flight_count <= in_flight_count + taken_count - (delivered ? 1 : 0);
      in_flight_sum <= in_flight_sum + taken_sum - (delivered ? 64'(token_root) + 1 : 0);
    end
  end

  a_token_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) delivered |-> in_flight_count > 0);

  a_token_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n)
      token_node_busy == '0 |-> in_flight_count == 0 && in_flight_sum == 0);

  a_token_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight_count != 0 |-> token_node_busy != '0);

  a_token_capacity :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight_count <= 2 * NODES);

  // Root monotonicity through the access bus: between loads a read never
  // returns a larger root for a vertex than an earlier read of it
  localparam int ID_W = `KUF_ID_W;
  localparam int LAYER_INDEX_W = (LAYERS > 1) ? $clog2(LAYERS) : 1;
  localparam int TILE_INDEX_W = (TILES > 1) ? $clog2(TILES) : 1;
  wire load_command = cmd_valid && cmd_code == `KUF_CMD_LOAD;
  logic [`KUF_CMD_W-1:0] last_cmd;
  always_ff @(posedge clk) begin
    if (!rst_n) last_cmd <= `KUF_CMD_NOP;
    else if (cmd_valid) last_cmd <= cmd_code;
  end
  logic [ACC_LATENCY-1:0] read_live;
  logic [`KUF_LAYER_W-1:0] read_layer[ACC_LATENCY];
  logic [`KUF_TILE_W-1:0] read_tile[ACC_LATENCY];
  logic seen[LAYERS][TILES];
  logic [ID_W-1:0] seen_root[LAYERS][TILES];
  logic [`KUF_GROWTH_W-1:0] seen_growth[LAYERS][TILES];
  wire [LAYER_INDEX_W-1:0] answer_layer = read_layer[ACC_LATENCY-1][LAYER_INDEX_W-1:0];
  wire [TILE_INDEX_W-1:0] answer_tile = read_tile[ACC_LATENCY-1][TILE_INDEX_W-1:0];
  wire [ID_W-1:0] answer_root = resp_root[R_WORD+`KUF_W_ROOT_LSB+:ID_W];
  wire [`KUF_GROWTH_W-1:0] answer_growth = resp_root[R_WORD+`KUF_W_GROWTH_LSB+:`KUF_GROWTH_W];
  wire answer = acc_resp_valid && read_live[ACC_LATENCY-1]
      && int'(read_layer[ACC_LATENCY-1]) < LAYERS && int'(read_tile[ACC_LATENCY-1]) < TILES;

  always_ff @(posedge clk) begin
    read_layer[0] <= acc_layer;
    read_tile[0] <= acc_tile;
    for (int stage = 1; stage < ACC_LATENCY; stage++) begin
      read_layer[stage] <= read_layer[stage-1];
      read_tile[stage] <= read_tile[stage-1];
    end
    if (!rst_n || load_command) begin
      read_live <= '0;
      for (int layer = 0; layer < LAYERS; layer++)
        for (int tile = 0; tile < TILES; tile++) seen[layer][tile] <= 1'b0;
    end else begin
      read_live <= {read_live[ACC_LATENCY-2:0], is_read};
      if (answer) begin
        seen[answer_layer][answer_tile] <= 1'b1;
        seen_root[answer_layer][answer_tile] <= answer_root;
        seen_growth[answer_layer][answer_tile] <= answer_growth;
      end
    end
  end

  a_root_read_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer && seen[answer_layer][answer_tile] |-> answer_root <= seen_root[answer_layer][answer_tile])
  else $error("array: root of layer %0d tile %0d read as %0d after %0d", answer_layer, answer_tile,
              answer_root, seen_root[answer_layer][answer_tile]);

  // Growth counts only rise between loads
  a_growth_read_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer && seen[answer_layer][answer_tile] |-> answer_growth >= seen_growth[answer_layer][answer_tile])
  else $error("array: growth of layer %0d tile %0d read as %0d after %0d", answer_layer, answer_tile,
              answer_growth, seen_growth[answer_layer][answer_tile]);

  // Edge rule at rest. From the first quiet cycle after a MERGE until the next
  // LOAD, MERGE, GROW or parity toggle no growth count or full bit may change,
  // so every read issued in that rest is checked against the edge rule and
  // against the far end of each edge read earlier in the same rest. A read in
  // the cycle of a command is left out, because the tile may apply either
  // first. A neighbour port with no tile behind it (a code cut off by a small
  // test array) is not checked. The weights, the layer count and the erasure
  // images are taken at the window's LOAD and its own load beats.
  localparam int WEIGHT_W = `KUF_WEIGHT_W;
  localparam int DATA_COLS = 2 * SLOTS + 1;
  localparam int DATA_BITS = (ROWS - 1) * DATA_COLS;
  localparam int REST_SETTLE = LEVELS + `KUF_TILE_PIPE_DEPTH + 1 + CPL_DEPTH;

  function automatic logic [WEIGHT_W-1:0] class_weight(input int edge_class);
    return WEIGHT_W'(cfg_weights >> (edge_class * WEIGHT_W));
  endfunction

  logic [`KUF_LAYER_W-1:0] window_layers;
  logic [WEIGHT_W-1:0] slot_weight[`KUF_CLASSES];
  logic [DATA_BITS-1:0] erased[LAYERS];
  logic [TILES-1:0] time_erased[LAYERS];

  // Load beats from PEEL to the next LOAD are contact jobs. Their erasure
  // field is whatever the loader last held, so it must not replace the image.
  logic contact_pass;
  always_ff @(posedge clk) begin
    if (!rst_n) contact_pass <= 1'b0;
    else if (cmd_valid && cmd_code == `KUF_CMD_PEEL) contact_pass <= 1'b1;
    else if (load_command) contact_pass <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (load_command) begin
      window_layers <= cfg_layers;
      slot_weight[0] <= cfg_basis ? class_weight(`KUF_CLASS_NESW) : class_weight(`KUF_CLASS_NWSE);
      slot_weight[1] <= cfg_basis ? class_weight(`KUF_CLASS_NWSE) : class_weight(`KUF_CLASS_NESW);
      slot_weight[2] <= class_weight(`KUF_CLASS_TIME);
      slot_weight[3] <= class_weight(`KUF_CLASS_BOUNDARY);
    end
    if (load_valid && !contact_pass && int'(load_layer) < LAYERS) begin
      erased[load_layer] <= load_erasure;
      time_erased[load_layer] <= load_time_erasure;
    end
  end

  // The window manager clears the time-erasure bits where no layer has an up
  // port: in code-capacity mode and on the newest layer of a final window
  wire window_load = load_valid && !contact_pass;
  wire final_top = cfg_final && {1'b0, load_layer} + 1'b1 == {1'b0, cfg_layers};

  a_time_erasure_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_load && load_time_erasure != '0 |-> cfg_time_edges && !final_top)
  else $error("array: time erasure %h on layer %0d, which has no up port", load_time_erasure, load_layer);

  c_time_erasure_inner :
  cover property (@(posedge clk) disable iff (!rst_n)
      window_load && load_time_erasure != '0 && {1'b0, load_layer} + 1'b1 < {1'b0, cfg_layers});

  c_time_erasure_open :
  cover property (@(posedge clk) disable iff (!rst_n)
      window_load && load_time_erasure != '0 && !cfg_final && {1'b0, load_layer} + 1'b1 == {1'b0, cfg_layers});

  c_time_erasure_contact :
  cover property (@(posedge clk) disable iff (!rst_n) load_valid && contact_pass && load_time_erasure != '0);

  wire parity_toggle = acc_valid && acc_op == `KUF_ACC_TOGGLE_PAR;
  wire store_command = cmd_valid && cmd_code inside {`KUF_CMD_LOAD, `KUF_CMD_MERGE, `KUF_CMD_GROW};
  logic resting;
  int unsigned rest_id;
  int unsigned command_age;
  logic [ACC_LATENCY-1:0] read_rest;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resting <= 1'b0;
      rest_id <= 0;
      command_age <= 0;
      read_rest <= '0;
    end else begin
      if (cmd_valid || parity_toggle) command_age <= 0;
      else if (command_age < REST_SETTLE) command_age <= command_age + 1;
      if (store_command || parity_toggle) begin
        resting <= 1'b0;
      end else if (!resting && last_cmd == `KUF_CMD_MERGE && command_age >= REST_SETTLE
                   && !cpl_active && !token_valid) begin
        resting <= 1'b1;
        rest_id <= rest_id + 1;
      end
      read_rest <= {read_rest[ACC_LATENCY-2:0], is_read && resting && !cmd_valid && !parity_toggle};
    end
  end

  // Words read in the current rest, tagged with its number
  int unsigned rest_tag[LAYERS][TILES];
  logic [`KUF_GROWTH_W-1:0] rest_growth[LAYERS][TILES];
  logic [`KUF_FULL_W-1:0] rest_full[LAYERS][TILES];
  logic rest_down[LAYERS][TILES];

  wire [`KUF_FULL_W-1:0] answer_full = resp_root[R_WORD+`KUF_W_FULL_LSB+:`KUF_FULL_W];
  wire answer_down = resp_root[R_DOWN_FULL];
  wire [`KUF_PORTS-1:0] answer_edge = resp_root[R_ROLE_EDGE+:`KUF_PORTS];
  wire [`KUF_PORTS-1:0] answer_boundary = resp_root[R_ROLE_BOUNDARY+:`KUF_PORTS];
  wire rest_answer = answer && read_rest[ACC_LATENCY-1] && int'(answer_layer) < int'(window_layers);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int layer = 0; layer < LAYERS; layer++)
        for (int tile = 0; tile < TILES; tile++) rest_tag[layer][tile] <= 0;
    end else if (rest_answer) begin
      rest_tag[answer_layer][answer_tile] <= rest_id;
      rest_growth[answer_layer][answer_tile] <= answer_growth;
      rest_full[answer_layer][answer_tile] <= answer_full;
      rest_down[answer_layer][answer_tile] <= answer_down;
    end
  end

  // Per port: full bit against the rule, and against the far end
  logic [`KUF_PORTS-1:0] rule_bad;
  logic [`KUF_PORTS-1:0] pair_bad;

  always_comb begin
    int layer;
    int tile;
    int row;
    int slot;
    int even;
    int data_row;
    int data_col;
    int peer_row;
    int peer_slot;
    int peer;
    logic erased_bit;
    logic [3:0] sum;
    rule_bad = '0;
    pair_bad = '0;
    data_row = 0;
    data_col = 0;
    peer_row = 0;
    peer_slot = 0;
    peer = 0;
    erased_bit = 1'b0;
    sum = '0;
    layer = int'(answer_layer);
    tile = int'(answer_tile);
    row = tile / SLOTS;
    slot = tile % SLOTS;
    even = (row % 2 == 0) ? 1 : 0;
    if (rest_answer) begin
      for (int port = 0; port < LINKS; port++) begin
        data_row = row - 1 + port / 2;
        data_col = 2 * slot + even + port % 2;
        erased_bit = (data_row >= 0 && data_row < ROWS - 1) ? erased[layer][data_row*DATA_COLS+data_col] : 1'b0;
        peer_row = row - 1 + 2 * (port / 2);
        peer_slot = slot - 1 + even + port % 2;
        if (answer_edge[port] && answer_boundary[port]) begin
          rule_bad[port] = answer_full[port] != (erased_bit || answer_growth >= slot_weight[3]);
        end else if (answer_edge[port] && peer_row >= 0 && peer_row < ROWS && peer_slot >= 0
                     && peer_slot < SLOTS) begin
          peer = peer_row * SLOTS + peer_slot;
          if (rest_tag[layer][peer] == rest_id) begin
            sum = {1'b0, answer_growth} + {1'b0, rest_growth[layer][peer]};
            pair_bad[port] = answer_full[port] != rest_full[layer][peer][LINKS-1-port];
            rule_bad[port] = answer_full[port]
                != (erased_bit || sum >= {1'b0, slot_weight[(port == 0 || port == 3) ? 0 : 1]});
          end
        end
      end
      if (answer_edge[`KUF_PORT_UP] && answer_boundary[`KUF_PORT_UP]) begin
        rule_bad[`KUF_PORT_UP] = answer_full[`KUF_PORT_UP]
            != (time_erased[layer][tile] || answer_growth >= slot_weight[2]);
      end else if (answer_edge[`KUF_PORT_UP] && layer + 1 < LAYERS) begin
        if (rest_tag[layer+1][tile] == rest_id) begin
          sum = {1'b0, answer_growth} + {1'b0, rest_growth[layer+1][tile]};
          pair_bad[`KUF_PORT_UP] = answer_full[`KUF_PORT_UP] != rest_down[layer+1][tile];
          rule_bad[`KUF_PORT_UP] = answer_full[`KUF_PORT_UP]
              != (time_erased[layer][tile] || sum >= {1'b0, slot_weight[2]});
        end
      end
      if (answer_edge[`KUF_PORT_DOWN] && layer >= 1) begin
        if (rest_tag[layer-1][tile] == rest_id) begin
          sum = {1'b0, answer_growth} + {1'b0, rest_growth[layer-1][tile]};
          pair_bad[`KUF_PORT_DOWN] = answer_down != rest_full[layer-1][tile][`KUF_PORT_UP];
          rule_bad[`KUF_PORT_DOWN] = answer_down
              != (time_erased[layer-1][tile] || sum >= {1'b0, slot_weight[2]});
        end
      end
    end
  end

  a_edge_rule :
  assert property (@(posedge clk) disable iff (!rst_n) rest_answer |-> rule_bad == '0)
  else $error("array: full bits of layer %0d tile %0d break the edge rule on ports %b (growth %0d, full %b, down %b)",
              answer_layer, answer_tile, rule_bad, answer_growth, answer_full, answer_down);

  a_edge_ends_agree :
  assert property (@(posedge clk) disable iff (!rst_n) rest_answer |-> pair_bad == '0)
  else $error("array: full bits of layer %0d tile %0d differ from the far ends on ports %b (full %b, down %b)",
              answer_layer, answer_tile, pair_bad, answer_full, answer_down);

  // PEEL between a decode and the next LOAD. Without it the next MERGE was
  // seen to leave parity on roots that hold no defect, and the window manager
  // always issues PEEL first.
  logic decoding;
  always_ff @(posedge clk) begin
    if (!rst_n) decoding <= 1'b0;
    else if (cmd_valid && cmd_code inside {`KUF_CMD_MERGE, `KUF_CMD_GROW})
      decoding <= 1'b1;
    else if (cmd_valid && cmd_code == `KUF_CMD_PEEL) decoding <= 1'b0;
  end

  a_peel_before_load :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_code == `KUF_CMD_LOAD |-> !decoding)
  else $error("array: LOAD after a growth phase with no PEEL in between");

  // Window settings the window manager never issues. They are checked at LOAD
  // and in every cycle up to the PEEL command, over which the settings are
  // held. The end of the peel is not visible on the array's ports, so the
  // engine's own cycles after the PEEL command are left to the window manager
  // checker.
  logic window_open;
  logic weights_nonzero;

  always_ff @(posedge clk) begin
    if (!rst_n) window_open <= 1'b0;
    else if (load_command) window_open <= 1'b1;
    else if (cmd_valid && cmd_code == `KUF_CMD_PEEL) window_open <= 1'b0;
  end

  always_comb begin
    weights_nonzero = 1'b1;
    for (int c = 0; c < `KUF_CLASSES; c++) begin
      if (cfg_weights[c*WEIGHT_W+:WEIGHT_W] == '0) weights_nonzero = 1'b0;
    end
  end

  a_weights_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) load_command || window_open |-> weights_nonzero)
  else $error("array: class weight of 0 in %h", cfg_weights);

  a_open_window_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (load_command || window_open) && !cfg_final |-> cfg_commit_layers < cfg_layers)
  else $error("array: window of %0d layers that is not final commits %0d", cfg_layers, cfg_commit_layers);

  // Completion bound: twice the longest path through the vertices plus two
  // hops, each costing a tile's quiet time and a wait for the token tree, then
  // the token and completion trees
  localparam int ACK_WAIT = 8;
  localparam int SEND_WAIT = ACK_WAIT + 4 * LINK_SLICES;
  localparam int SCAN_WAIT = SEND_WAIT + 6;
  localparam int TILE_QUIET = 3 * LAYERS * LAYERS * SCAN_WAIT;
  localparam int TOKEN_DRAIN = LEVELS + 2 * NODES;
  localparam int LONGEST_PATH = TILES * LAYERS - 1;
  localparam int COMPLETION_BOUND =
      (2 * LONGEST_PATH + 2) * (TILE_QUIET + TOKEN_DRAIN) + TOKEN_DRAIN + CPL_DEPTH;

  wire input_event = cmd_valid || load_valid || acc_valid;

  // Bounded completion: with no input and no held token, activity ends within
  // COMPLETION_BOUND cycles
  int unsigned idle_count;
  always_ff @(posedge clk) begin
    if (!rst_n || input_event || (token_valid && !token_ready)) idle_count <= 0;
    else if (idle_count < COMPLETION_BOUND) idle_count <= idle_count + 1;
  end

  a_bounded_completion :
  assert property (@(posedge clk) disable iff (!rst_n) idle_count >= COMPLETION_BOUND |-> !cpl_active);

  // After LOAD and PEEL no tile scans, sends or holds a token, so the root
  // falls once the last input has crossed the command tree, the tile pipeline
  // and its write-back cycle, and the completion tree. This is 7 cycles on the
  // 3x3x4 array, where it is proved, and only the tree depths change with size.
  localparam int LOAD_PEEL_BOUND = LEVELS + `KUF_TILE_PIPE_DEPTH + 1 + CPL_DEPTH;

  a_load_peel_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_cmd inside {`KUF_CMD_LOAD, `KUF_CMD_PEEL} && idle_count >= LOAD_PEEL_BOUND |-> !cpl_active)
  else $error("array: completion root active %0d cycles after the last input of a LOAD or PEEL", $sampled(idle_count));

  // Inputs reach the tiles LEVELS cycles after the array ports
  logic [LEVELS:0] input_delay;
  always_ff @(posedge clk) begin
    if (!rst_n) input_delay <= '0;
    else input_delay <= {input_delay[LEVELS-1:0], input_event};
  end
  wire tile_input = input_event || (|input_delay);

  // Per-tile progress, the twins of the tile proofs. While nothing arrives,
  // an active tile takes its next scan within SCAN_WAIT cycles. The scan pick
  // (take_scan) is read from inside each tile.

  genvar progress_row;
  genvar progress_slot;
  generate
    for (progress_row = 0; progress_row < ROWS; progress_row++) begin : g_progress_row
      for (progress_slot = 0; progress_slot < SLOTS; progress_slot++) begin : g_progress
        localparam int TILE = progress_row * SLOTS + progress_slot;
        wire [LINKS-1:0] requests = li_req[TILE*LINKS+:LINKS];
        wire held = tile_tok_valid[TILE] && !tile_tok_ready[TILE];
        wire scan = kuf_tile_array.g_row[progress_row].g_slot[progress_slot].u_tile.u_select.take_scan;
        int unsigned stall;

        always_ff @(posedge clk) begin
          if (!rst_n || tile_input || (|requests) || held || !tile_cpl_active[TILE] || scan)
            stall <= 0;
          else if (stall < SCAN_WAIT) stall <= stall + 1;
        end

        a_scan_in_time :
        assert property (@(posedge clk) disable iff (!rst_n) stall < SCAN_WAIT);
      end
    end
  endgenerate

  // Spatial edges found newly full in MERGE. A receiver sets its bit for a
  // ROOT message while the far end's bit in the same layer is still clear, so
  // it found the edge first. Both ends are read from inside the tiles.
  localparam int WORD_W = `KUF_WORD_W;
  localparam [1:0] SOURCE_MESSAGE = 2'd2;
  logic [TILES*LINKS-1:0] edge_first;
  logic [LINKS-1:0] port_first;

  genvar first_row;
  genvar first_slot;
  genvar first_port;
  generate
    for (first_row = 0; first_row < ROWS; first_row++) begin : g_first_row
      for (first_slot = 0; first_slot < SLOTS; first_slot++) begin : g_first_slot
        localparam int TILE = first_row * SLOTS + first_slot;
        localparam int EVEN = (first_row % 2 == 0) ? 1 : 0;
        for (first_port = 0; first_port < LINKS; first_port++) begin : g_first_port
          localparam int PEER_ROW = first_row - 1 + 2 * (first_port / 2);
          localparam int PEER_SLOT = first_slot - 1 + EVEN + first_port % 2;
          localparam int NEAR_BIT = `KUF_W_FULL_LSB + first_port;
          localparam int FAR_BIT = `KUF_W_FULL_LSB + LINKS - 1 - first_port;

          if (PEER_ROW >= 0 && PEER_ROW < ROWS && PEER_SLOT >= 0 && PEER_SLOT < SLOTS) begin : g_peer
            wire s1_write = kuf_tile_array.g_row[first_row].g_slot[first_slot].u_tile.s1_write;
            wire [1:0] source = kuf_tile_array.g_row[first_row].g_slot[first_slot].u_tile.r1_source_reg;
            wire kind = kuf_tile_array.g_row[first_row].g_slot[first_slot].u_tile.r1_kind_reg[0];
            wire [2:0] from = kuf_tile_array.g_row[first_row].g_slot[first_slot].u_tile.r1_port_reg;
            wire [`KUF_LAYER_W-1:0] layer =
                kuf_tile_array.g_row[first_row].g_slot[first_slot].u_tile.r1_layer_reg;
            wire [`KUF_WORD_W-1:0] word = kuf_tile_array.g_row[first_row].g_slot[first_slot].u_tile.word;
            wire [`KUF_WORD_W-1:0] write_word =
                kuf_tile_array.g_row[first_row].g_slot[first_slot].u_tile.write_word;
            wire [LAYERS*WORD_W-1:0] far_store =
                kuf_tile_array.g_row[PEER_ROW].g_slot[PEER_SLOT].u_tile.store_flat;
            wire far_full = int'(layer) < LAYERS && far_store[int'(layer)*WORD_W+FAR_BIT];

            assign edge_first[TILE*LINKS+first_port] = s1_write && source == SOURCE_MESSAGE &&
                kind == `KUF_KIND_ROOT && int'(from) == first_port && !word[NEAR_BIT] &&
                write_word[NEAR_BIT] && !far_full;
          end else begin : g_no_peer
            assign edge_first[TILE*LINKS+first_port] = 1'b0;
          end
        end
      end
    end
  endgenerate

  always_comb begin
    port_first = '0;
    for (int tile = 0; tile < TILES; tile++) port_first |= edge_first[tile*LINKS+:LINKS];
  end

  // A receiver on each port finds its edge newly full first
  c_new_edge_nw :
  cover property (@(posedge clk) disable iff (!rst_n) port_first[`KUF_PORT_NW]);

  c_new_edge_ne :
  cover property (@(posedge clk) disable iff (!rst_n) port_first[`KUF_PORT_NE]);

  c_new_edge_sw :
  cover property (@(posedge clk) disable iff (!rst_n) port_first[`KUF_PORT_SW]);

  c_new_edge_se :
  cover property (@(posedge clk) disable iff (!rst_n) port_first[`KUF_PORT_SE]);

  // Four-phase handshake at every tile port, boundary cells included. These
  // are the concurrent twins of the handshake proof of the formal harness.
  // They skip the first sample after reset, whose past values come from
  // inside it.
  genvar endpoint;
  generate
    for (endpoint = 0; endpoint < TILES * LINKS; endpoint++) begin : g_endpoint
      a_out_req_rise :
      assert property (@(posedge clk) disable iff (!rst_n || age == 0) $rose(lo_req[endpoint]) |-> !$past(lo_ack[endpoint]));
      a_out_req_fall :
      assert property (@(posedge clk) disable iff (!rst_n || age == 0) $fell(lo_req[endpoint]) |-> $past(lo_ack[endpoint]));
      a_out_ack_rise :
      assert property (@(posedge clk) disable iff (!rst_n || age == 0) $rose(lo_ack[endpoint]) |-> $past(lo_req[endpoint]));
      a_out_ack_fall :
      assert property (@(posedge clk) disable iff (!rst_n || age == 0) $fell(lo_ack[endpoint]) |-> !$past(lo_req[endpoint]));
      a_in_req_rise :
      assert property (@(posedge clk) disable iff (!rst_n || age == 0) $rose(li_req[endpoint]) |-> !$past(li_ack[endpoint]));
      a_in_req_fall :
      assert property (@(posedge clk) disable iff (!rst_n || age == 0) $fell(li_req[endpoint]) |-> $past(li_ack[endpoint]));
      a_in_ack_rise :
      assert property (@(posedge clk) disable iff (!rst_n || age == 0) $rose(li_ack[endpoint]) |-> $past(li_req[endpoint]));
      a_in_ack_fall :
      assert property (@(posedge clk) disable iff (!rst_n || age == 0) $fell(li_ack[endpoint]) |-> !$past(li_req[endpoint]));

      int unsigned serve_wait;
      always_ff @(posedge clk) begin
        if (!rst_n || tile_input || !li_req[endpoint] || li_ack[endpoint]) serve_wait <= 0;
        else if (serve_wait < ACK_WAIT) serve_wait <= serve_wait + 1;
      end

      a_ack_in_time :
      assert property (@(posedge clk) disable iff (!rst_n) serve_wait < ACK_WAIT);

      // Data is taken straight from the port slices. With a net declared
      // inside this loop as a copy, $past of the copy stayed 0 in the
      // simulator, so the check failed although the port wires were stable.
      a_out_data_stable :
      assert property (@(posedge clk) disable iff (!rst_n || age == 0)
          $past(lo_req[endpoint]) && !$past(lo_ack[endpoint])
          |-> lo_data[endpoint*`KUF_MSG_W+:`KUF_MSG_W] == $past(lo_data[endpoint*`KUF_MSG_W+:`KUF_MSG_W]));
      a_in_data_stable :
      assert property (@(posedge clk) disable iff (!rst_n || age == 0)
          $past(li_req[endpoint]) && !$past(li_ack[endpoint])
          |-> li_data[endpoint*`KUF_MSG_W+:`KUF_MSG_W] == $past(li_data[endpoint*`KUF_MSG_W+:`KUF_MSG_W]));
    end
  endgenerate

  // A message in flight keeps its sender active
  genvar row;
  genvar slot;
  genvar port;
  generate
    for (row = 0; row < ROWS; row++) begin : g_row
      for (slot = 0; slot < SLOTS; slot++) begin : g_slot
        localparam int TILE = row * SLOTS + slot;
        localparam int EVEN = (row % 2 == 0) ? 1 : 0;
        for (port = 0; port < LINKS; port++) begin : g_port
          localparam int NEAR = TILE * LINKS + port;
          localparam int PEER_ROW = row - 1 + 2 * (port / 2);
          localparam int PEER_SLOT = slot - 1 + EVEN + port % 2;
          localparam bit PEER_VALID = (PEER_ROW >= 0) && (PEER_ROW < ROWS)
                                      && (PEER_SLOT >= 0) && (PEER_SLOT < SLOTS);
          localparam int FAR = PEER_VALID ? (PEER_ROW * SLOTS + PEER_SLOT) * LINKS + (LINKS - 1 - port) : NEAR;
          wire in_flight = lo_req[NEAR] || lo_ack[NEAR] || (PEER_VALID && (li_req[FAR] || li_ack[FAR]));

          a_link_counted :
          assert property (@(posedge clk) disable iff (!rst_n) in_flight |-> tile_cpl_active[TILE]);
        end
      end
    end
  endgenerate

endmodule

bind kuf_tile_array kuf_array_checker #(
    .ROWS       (ROWS),
    .SLOTS      (SLOTS),
    .LEVELS     (LEVELS),
    .NODES      (NODES),
    .RESP_W     (RESP_W),
    .R_WORD     (R_WORD),
    .R_DOWN_FULL(R_DOWN_FULL),
    .R_ROLE_EDGE(R_ROLE_EDGE),
    .R_ROLE_BOUNDARY(R_ROLE_BOUNDARY),
    .ACC_LATENCY(ACC_LATENCY),
    .ACC_DEPTH  (ACC_DEPTH),
    .CPL_DEPTH  (CPL_DEPTH),
    .MIN_DEPTH  (MIN_DEPTH),
    .LAYERS     (LAYERS),
    .LINK_SLICES(LINK_SLICES)
) u_array_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .cmd_valid        (cmd_valid),
    .cmd_code         (cmd_code),
    .cfg_layers       (cfg_layers),
    .cfg_commit_layers(cfg_commit_layers),
    .cfg_final        (cfg_final),
    .cfg_time_edges   (cfg_time_edges),
    .cfg_basis        (cfg_basis),
    .cfg_weights      (cfg_weights),
    .load_valid       (load_valid),
    .load_layer       (load_layer),
    .load_erasure     (load_erasure),
    .load_time_erasure(load_time_erasure),
    .acc_valid        (acc_valid),
    .acc_op           (acc_op),
    .acc_layer        (acc_layer),
    .acc_tile         (acc_tile),
    .acc_resp_valid   (acc_resp_valid),
    .token_valid      (token_valid),
    .token_ready      (token_ready),
    .min_valid        (min_valid),
    .min_layer        (min_layer),
    .min_tile         (min_tile),
    .cpl_active       (cpl_active),
    .cpl_odd          (cpl_odd),
    .tile_resp        (tile_resp),
    .resp_root        (resp_root),
    .tile_min_valid   (tile_min_valid),
    .tile_min_layer   (tile_min_layer),
    .tile_cpl_active  (tile_cpl_active),
    .tile_cpl_odd     (tile_cpl_odd),
    .tile_tok_valid   (tile_tok_valid),
    .tile_tok_ready   (tile_tok_ready),
    .tile_tok_root    (tile_tok_root),
    .token_root       (token_root),
    .token_node_busy  (token_node_busy),
    .lo_req           (lo_req),
    .lo_data          (lo_data),
    .lo_ack           (lo_ack),
    .li_req           (li_req),
    .li_data          (li_data),
    .li_ack           (li_ack)
);
