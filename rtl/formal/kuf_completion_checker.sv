// Completion checker of the tile array, the twin of the completion proofs

`include "kuf_defs.vh"

module kuf_completion_checker #(
    parameter ROWS        = `KUF_ROWS,
    parameter SLOTS       = `KUF_SLOTS,
    parameter LAYERS      = `KUF_LAYERS,
    parameter LEVELS      = 4,
    parameter NODES       = 49,
    parameter LINK_SLICES = 0
) (
    input logic clk,
    input logic rst_n,

    input logic                    cmd_valid,
    input logic [  `KUF_CMD_W-1:0] cmd_code,
    input logic                    load_valid,
    input logic                    acc_valid,
    input logic [`KUF_ACC_OP_W-1:0] acc_op,
    input logic [`KUF_LAYER_W-1:0] cfg_layers,
    input logic                    token_valid,
    input logic                    token_ready,
    input logic                    cpl_active,

    input logic [              3*ROWS*SLOTS-1:0] tile_valid,
    input logic [                     NODES-1:0] token_node_busy,
    input logic [ROWS*SLOTS*`KUF_LINKS-1:0]      li_req,
    input logic [ROWS*SLOTS*`KUF_LINKS-1:0]      li_ack
);

  localparam int TILES = ROWS * SLOTS;
  localparam int LINKS = `KUF_LINKS;
  localparam int CPL_DEPTH = LEVELS;
  localparam int SETTLE = LEVELS + `KUF_TILE_PIPE_DEPTH + CPL_DEPTH;
  localparam int REST_START = 4;
  localparam int IDLE_BOUND = 7;
  localparam int PHASE_STEP = 2;
  localparam int STILL_TAIL = CPL_DEPTH + 3;
  localparam int LINK_MAX = (LINK_SLICES == 0) ? 2 : 7;
  localparam int SCAN_WEIGHT = 1 + LINK_MAX * LINKS + 2;
  localparam int VERTEX_WEIGHT = SCAN_WEIGHT + 1;
  localparam int FLIGHT_MAX = LINK_MAX * LINKS + 2 + 1 + SCAN_WEIGHT;
  localparam int GROW_TILE_MAX = 2 * VERTEX_WEIGHT * LAYERS + FLIGHT_MAX;
  localparam int GROW_BOUND = REST_START + PHASE_STEP * (TILES * GROW_TILE_MAX + 2) + STILL_TAIL;
  localparam bit MEASURED = LINK_SLICES <= 1;
  localparam logic [1:0] PHASE_IDLE = 2'd0;
  localparam logic [1:0] PHASE_MERGE = 2'd1;
  localparam logic [1:0] PHASE_GROW = 2'd3;
  localparam logic [1:0] SOURCE_MESSAGE = 2'd2;
  localparam logic [1:0] SOURCE_SCAN = 2'd3;

  function automatic logic [1:0] phase_of(input logic [`KUF_CMD_W-1:0] code);
    case (code)
      `KUF_CMD_MERGE: return PHASE_MERGE;
      `KUF_CMD_GROW: return PHASE_GROW;
      default: return PHASE_IDLE;
    endcase
  endfunction

  function automatic int unsigned ones(input logic [LAYERS-1:0] bits);
    ones = 0;
    for (int index = 0; index < LAYERS; index++) ones += bits[index];
  endfunction

  // Rest, the completion rule and the commands as the tiles see them
  wire env_event = cmd_valid || load_valid || acc_valid;
  int unsigned rest;
  int unsigned since;
  int unsigned quiet;
  int unsigned age;
  logic [`KUF_CMD_W-1:0] last_cmd;
  logic loaded;
  logic loading;
  logic [LEVELS+1:1] cmd_delay;
  logic [`KUF_CMD_W-1:0] code_delay[LEVELS];
  logic [LEVELS+1:1] load_delay;
  logic [LEVELS:1] acc_delay;
  logic [LEVELS:1] read_delay;
  logic [1:0] tile_phase;
  logic contact;
  logic tile_contact;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rest <= 0;
      since <= 0;
      quiet <= 0;
      age <= 0;
      last_cmd <= `KUF_CMD_NOP;
      loaded <= 1'b0;
      loading <= 1'b0;
      cmd_delay <= '0;
      load_delay <= '0;
      acc_delay <= '0;
      read_delay <= '0;
      tile_phase <= PHASE_IDLE;
      contact <= 1'b0;
      tile_contact <= 1'b0;
    end else begin
      rest <= (env_event || (token_valid && !token_ready)) ? 0 : rest + 1;
      since <= env_event ? 0 : since + 1;
      quiet <= (cpl_active || token_valid) ? 0 : quiet + 1;
      if (age < 8) age <= age + 1;
      if (cmd_valid) begin
        last_cmd <= cmd_code;
        loaded <= 1'b1;
        loading <= cmd_code == `KUF_CMD_LOAD;
        if (cmd_code == `KUF_CMD_PEEL) contact <= 1'b1;
        if (cmd_code == `KUF_CMD_LOAD) contact <= 1'b0;
      end
      cmd_delay <= {cmd_delay[LEVELS:1], cmd_valid};
      load_delay <= {load_delay[LEVELS:1], load_valid};
      acc_delay <= {acc_delay, acc_valid};
      read_delay <= {read_delay, acc_valid && (acc_op == `KUF_ACC_READ || acc_op == `KUF_ACC_READ_MARK)};
      if (cmd_delay[LEVELS]) tile_phase <= phase_of(code_delay[LEVELS-1]);
      if (cmd_delay[LEVELS] && code_delay[LEVELS-1] == `KUF_CMD_PEEL) tile_contact <= 1'b1;
      if (cmd_delay[LEVELS] && code_delay[LEVELS-1] == `KUF_CMD_LOAD) tile_contact <= 1'b0;
    end
    code_delay[0] <= cmd_code;
    for (int stage = 1; stage < LEVELS; stage++) code_delay[stage] <= code_delay[stage-1];
  end

  wire phase_over = since >= SETTLE && quiet >= CPL_DEPTH;
  wire tokens_empty = token_node_busy == '0;

  a_phase_follows :
  assert property (@(posedge clk) disable iff (!rst_n) !(|cmd_delay[LEVELS:1]) |-> tile_phase == phase_of(last_cmd));
  a_contact_follows :
  assert property (@(posedge clk) disable iff (!rst_n) !(|cmd_delay[LEVELS:1]) |-> tile_contact == contact);
  a_contact_cmd :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_cmd == `KUF_CMD_LOAD || last_cmd == `KUF_CMD_PEEL |-> contact == (last_cmd == `KUF_CMD_PEEL));
  a_loading :
  assert property (@(posedge clk) disable iff (!rst_n) loading |-> last_cmd == `KUF_CMD_LOAD);
  a_unloaded :
  assert property (@(posedge clk) disable iff (!rst_n) !loaded |-> last_cmd == `KUF_CMD_NOP);
  a_known_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) last_cmd <= `KUF_CMD_PEEL);
  a_rest_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rest >= 1 |-> !cmd_delay[1] && !load_delay[1] && !acc_delay[1]) and
      (rest >= 2 |-> !cmd_delay[2] && !load_delay[LEVELS] && !acc_delay[LEVELS]) and
      (rest >= LEVELS + 1 |-> !cmd_delay[LEVELS+1] && !load_delay[LEVELS+1]));

  genvar stage;
  generate
    for (stage = 1; stage <= LEVELS; stage++) begin : g_stage
      a_code_delay :
      assert property (@(posedge clk) disable iff (!rst_n) cmd_delay[stage] |-> code_delay[stage-1] == last_cmd);
    end
  endgenerate

  // Token tree
  genvar level;
  genvar node;
  generate
    for (level = 1; level <= LEVELS; level++) begin : g_token_level
      for (node = 0; node < (TILES + (1 << (2 * level)) - 1) >> (2 * level); node++) begin : g_token_node
        a_token_count :
        assert property (@(posedge clk) disable iff (!rst_n)
            kuf_tile_array.u_token_tree.g_level[level].g_node[node].count_reg <= 2'd2);
      end
    end
  endgenerate

  // Tiles
  logic [TILES-1:0] tile_transport;
  logic [TILES-1:0] tile_job;
  logic [TILES-1:0] tile_r1;
  logic [TILES-1:0] tile_work;
  logic [TILES-1:0] tile_grow_fell;

  genvar row;
  genvar slot;
  genvar port;
  generate
    for (row = 0; row < ROWS; row++) begin : g_row
      for (slot = 0; slot < SLOTS; slot++) begin : g_slot
        localparam int TILE = row * SLOTS + slot;
        localparam int EVEN = (row % 2 == 0) ? 1 : 0;

        wire [1:0] phase = kuf_tile_array.g_row[row].g_slot[slot].u_tile.phase_reg;
        wire r1_valid = kuf_tile_array.g_row[row].g_slot[slot].u_tile.r1_valid_reg;
        wire [1:0] r1_source = kuf_tile_array.g_row[row].g_slot[slot].u_tile.r1_source_reg;
        wire [1:0] r1_kind = kuf_tile_array.g_row[row].g_slot[slot].u_tile.r1_kind_reg;
        wire [`KUF_LAYER_W-1:0] r1_layer = kuf_tile_array.g_row[row].g_slot[slot].u_tile.r1_layer_reg;
        wire [2:0] r1_port = kuf_tile_array.g_row[row].g_slot[slot].u_tile.r1_port_reg;
        wire [LINKS-1:0] lo_req = kuf_tile_array.g_row[row].g_slot[slot].u_tile.lo_req_reg;
        wire [LINKS-1:0] lo_ack = kuf_tile_array.g_row[row].g_slot[slot].u_tile.lo_ack;
        wire [LINKS-1:0] in_req = kuf_tile_array.g_row[row].g_slot[slot].u_tile.li_req;
        wire [LINKS-1:0] in_ack = kuf_tile_array.g_row[row].g_slot[slot].u_tile.li_ack_reg;
        wire push_up = kuf_tile_array.g_row[row].g_slot[slot].u_tile.push_up_reg;
        wire push_down = kuf_tile_array.g_row[row].g_slot[slot].u_tile.push_down_reg;
        wire tok_valid = kuf_tile_array.g_row[row].g_slot[slot].u_tile.tok_valid_reg;
        wire msg_kind = kuf_tile_array.g_row[row].g_slot[slot].u_tile.msg_kind_reg;
        wire [LAYERS-1:0] busy = kuf_tile_array.g_row[row].g_slot[slot].u_tile.busy_col;
        wire contact_pass = kuf_tile_array.g_row[row].g_slot[slot].u_tile.contact_pass_reg;
        wire [LAYERS-1:0] parity = kuf_tile_array.g_row[row].g_slot[slot].u_tile.parity_col;
        wire [`KUF_LAYER_W-1:0] layers = kuf_tile_array.g_row[row].g_slot[slot].u_tile.cfg_layers;
        wire take_scan = kuf_tile_array.g_row[row].g_slot[slot].u_tile.u_select.take_scan;
        wire [`KUF_LAYER_W-1:0] pick_layer = kuf_tile_array.g_row[row].g_slot[slot].u_tile.u_select.search_layer;
        wire [`KUF_PORTS-1:0] send = kuf_tile_array.g_row[row].g_slot[slot].u_tile.u_update.send;
        logic [LAYERS-1:0] in_window;

        always_comb for (int layer = 0; layer < LAYERS; layer++) in_window[layer] = layer < int'(layers);

        wire r1_scan = r1_valid && r1_source == SOURCE_SCAN;
        wire r1_message = r1_valid && r1_source == SOURCE_MESSAGE;
        wire outputs_clear = ~|lo_req && ~|lo_ack && !push_up && !push_down && !tok_valid;
        wire phase_kind = (phase == PHASE_GROW) ? `KUF_KIND_ODD : `KUF_KIND_ROOT;

        assign tile_transport[TILE] = |lo_req || |lo_ack || |in_req || |in_ack || push_up ||
            push_down || tok_valid;
        assign tile_job[TILE] = r1_scan || r1_message;
        assign tile_r1[TILE] = r1_valid;
        assign tile_work[TILE] = (phase == PHASE_GROW) ? |(parity & ~busy & in_window) :
            (phase != PHASE_IDLE) && |(busy & in_window);

        a_phase :
        assert property (@(posedge clk) disable iff (!rst_n) phase == tile_phase);
        a_contact :
        assert property (@(posedge clk) disable iff (!rst_n) contact_pass == tile_contact);
        // The random testbench also reads after a quiet MERGE, which the
        // tile allows, so a read here only needs a tile with nothing pending.
        a_idle_inputs :
        assert property (@(posedge clk) disable iff (!rst_n)
            load_delay[LEVELS] || read_delay[LEVELS] |->
            phase == PHASE_IDLE || (!load_delay[LEVELS] && !tile_transport[TILE] && !tile_job[TILE]));
        a_tile_inputs :
        assert property (@(posedge clk) disable iff (!rst_n)
            tile_valid[TILE*3+:3] == {acc_delay[LEVELS], load_delay[LEVELS], cmd_delay[LEVELS]});
        a_layers :
        assert property (@(posedge clk) disable iff (!rst_n)
            age > LEVELS && cfg_layers == $past(cfg_layers, LEVELS) |-> layers == cfg_layers);
        a_rest_jobs :
        assert property (@(posedge clk) disable iff (!rst_n) rest >= 3 && r1_valid |-> r1_message || r1_scan);
        a_scan_alone :
        assert property (@(posedge clk) disable iff (!rst_n) r1_scan |-> outputs_clear);
        a_scan_kind :
        assert property (@(posedge clk) disable iff (!rst_n) r1_scan && !cmd_delay[LEVELS+1] |-> r1_kind == phase);
        a_message_kind :
        assert property (@(posedge clk) disable iff (!rst_n)
            phase != PHASE_IDLE && (|lo_req || push_up || push_down) |-> msg_kind == phase_kind);
        a_job_kind :
        assert property (@(posedge clk) disable iff (!rst_n)
            phase != PHASE_IDLE && r1_message |-> r1_kind == {1'b0, phase_kind});
        a_no_token :
        assert property (@(posedge clk) disable iff (!rst_n) phase != PHASE_MERGE |-> !tok_valid);
        a_idle_still :
        assert property (@(posedge clk) disable iff (!rst_n)
            phase == PHASE_IDLE |-> !tile_transport[TILE] && !r1_message && (!r1_scan || load_delay[LEVELS+1]));

        // Tile measures, as the proof defines them
        logic [4*LINKS-1:0] link_weight;
        logic [LAYERS-1:0] scanned;
        int unsigned flight;
        int unsigned grow_measure;
        int unsigned grow_past;

        for (port = 0; port < LINKS; port++) begin : g_port
          localparam int PEER_ROW = row - 1 + 2 * (port / 2);
          localparam int PEER_SLOT = slot - 1 + EVEN + port % 2;
          localparam bit PEER_VALID = (PEER_ROW >= 0) && (PEER_ROW < ROWS) && (PEER_SLOT >= 0) &&
              (PEER_SLOT < SLOTS);
          localparam int FAR = PEER_VALID ? (PEER_ROW * SLOTS + PEER_SLOT) * LINKS + (LINKS - 1 - port) : 0;

          if (LINK_SLICES == 0 || !PEER_VALID) begin : g_direct
            assign link_weight[port*4+:4] = lo_req[port] ? (lo_ack[port] ? 4'd1 : 4'd2) :
                (lo_ack[port] ? 4'd1 : 4'd0);
          end else begin : g_slice
            wire [3:0] state = {lo_req[port], li_req[FAR], li_ack[FAR], lo_ack[port]};

            always_comb begin
              case (state)
                4'b1000: link_weight[port*4+:4] = 4'd7;
                4'b1100: link_weight[port*4+:4] = 4'd6;
                4'b1110: link_weight[port*4+:4] = 4'd5;
                4'b1111: link_weight[port*4+:4] = 4'd4;
                4'b0111: link_weight[port*4+:4] = 4'd3;
                4'b0011: link_weight[port*4+:4] = 4'd2;
                4'b0001: link_weight[port*4+:4] = 4'd1;
                default: link_weight[port*4+:4] = (state == 4'b0000) ? 4'd0 : 4'd7;
              endcase
            end

            if (LINK_SLICES == 1) begin : g_one
              a_slice_state :
              assert property (@(posedge clk) disable iff (!rst_n)
                  state inside {4'b0000, 4'b1000, 4'b1100, 4'b1110, 4'b1111, 4'b0111, 4'b0011, 4'b0001});
            end
          end
        end

        always_comb begin
          scanned = '0;
          flight = 0;
          for (int index = 0; index < LAYERS; index++)
            if ((take_scan && int'(pick_layer) == index) || (r1_scan && int'(r1_layer) == index)) scanned[index] = 1'b1;
          for (int index = 0; index < LINKS; index++) flight += link_weight[index*4+:4];
          flight += push_up + push_down;
          if (r1_valid && !(r1_message && r1_port < LINKS)) flight += 1;
          if (r1_scan) flight += LINK_MAX * ones(send[LINKS-1:0]) + send[`KUF_PORT_UP] + send[`KUF_PORT_DOWN];
          if (take_scan) flight += SCAN_WEIGHT;
          grow_measure = flight + VERTEX_WEIGHT * (ones(~busy & in_window & ~scanned) +
              ones(~parity & ~busy & in_window));
        end

        always_ff @(posedge clk) grow_past <= grow_measure;

        assign tile_grow_fell[TILE] = grow_measure < grow_past;

        if (MEASURED) begin : g_measured
          a_grow_bounded :
          assert property (@(posedge clk) disable iff (!rst_n)
              rest >= REST_START && tile_phase == PHASE_GROW |-> grow_measure <= GROW_TILE_MAX);
          a_grow_shrinks :
          assert property (@(posedge clk) disable iff (!rst_n)
              rest > REST_START && tile_phase == PHASE_GROW |-> grow_measure <= grow_past);
        end
      end
    end
  endgenerate

  wire array_still = !(|tile_transport) && !(|tile_r1) && !(|tile_work) && tokens_empty;

  a_over_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_over |-> !(|tile_transport) && !(|tile_job) && !(|tile_work) && tokens_empty);
  a_command_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_delay[LEVELS] |-> !(|tile_transport) && !(|tile_job) && !(|tile_work) && tokens_empty);
  a_tokens_merge :
  assert property (@(posedge clk) disable iff (!rst_n) tile_phase != PHASE_MERGE |-> tokens_empty);

  // Completion after LOAD and PEEL
  a_idle_done :
  assert property (@(posedge clk) disable iff (!rst_n) tile_phase == PHASE_IDLE && rest >= IDLE_BOUND |-> !cpl_active);

  // Progress of GROW, and the bound that follows from it
  int unsigned grow_stall;
  int unsigned still_count;
  logic still_past;

  wire grow_counting = tile_phase == PHASE_GROW && rest >= REST_START;

  always_ff @(posedge clk) begin
    still_past <= array_still;
    grow_stall <= (!rst_n || !grow_counting || array_still || (|tile_grow_fell)) ? 0 : grow_stall + 1;
    still_count <= (!rst_n || !grow_counting || !array_still) ? 0 : still_count + 1;
  end

  generate
    if (MEASURED) begin : g_progress
      a_grow_step :
      assert property (@(posedge clk) disable iff (!rst_n) grow_counting |-> grow_stall < PHASE_STEP);
      a_stays_still :
      assert property (@(posedge clk) disable iff (!rst_n) grow_counting && rest > REST_START && still_past |-> array_still);
      a_root_quiet :
      assert property (@(posedge clk) disable iff (!rst_n) grow_counting && still_count >= STILL_TAIL |-> !cpl_active);
      a_grow_done :
      assert property (@(posedge clk) disable iff (!rst_n) tile_phase == PHASE_GROW && rest >= GROW_BOUND |-> !cpl_active);
    end
  endgenerate

endmodule

bind kuf_tile_array kuf_completion_checker #(
    .ROWS       (ROWS),
    .SLOTS      (SLOTS),
    .LAYERS     (LAYERS),
    .LEVELS     (LEVELS),
    .NODES      (NODES),
    .LINK_SLICES(LINK_SLICES)
) u_completion_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .cmd_valid      (cmd_valid),
    .cmd_code       (cmd_code),
    .load_valid     (load_valid),
    .acc_valid      (acc_valid),
    .acc_op         (acc_op),
    .cfg_layers     (cfg_layers),
    .token_valid    (token_valid),
    .token_ready    (token_ready),
    .cpl_active     (cpl_active),
    .tile_valid     (tile_valid),
    .token_node_busy(token_node_busy),
    .li_req         (li_req),
    .li_ack         (li_ack)
);
