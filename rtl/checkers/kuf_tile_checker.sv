// Vertex tile checker

`include "kuf_defs.vh"

module kuf_tile_checker #(
    parameter LAYERS = `KUF_LAYERS
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          load_valid,
    input logic                          acc_valid,
    input logic [     `KUF_ACC_OP_W-1:0] acc_op,
    input logic                          acc_row_north,
    input logic                          acc_row_own,
    input logic                          acc_row_south,
    input logic                          acc_slot_own,
    input logic                          cmd_valid,
    input logic [        `KUF_CMD_W-1:0] cmd_code,
    input logic [      `KUF_LAYER_W-1:0] cfg_layers,
    input logic                          cfg_final,
    input logic                          cfg_time_edges,
    input logic                          row_code,
    input logic                          column_code,
    input logic                          load_time_bit,
    input logic [     `KUF_WEIGHT_W-1:0] time_weight,
    input logic [        `KUF_LINKS-1:0] lo_req,
    input logic                          tok_valid,
    input logic [         `KUF_ID_W-1:0] tok_root,
    input logic                          tok_ready,
    input logic [LAYERS*`KUF_WORD_W-1:0] store_flat,
    input logic [            LAYERS-1:0] layer_write,
    input logic                          r1_valid_reg,
    input logic [                   1:0] r1_source_reg,
    input logic                          message_kind,
    input logic [      `KUF_LAYER_W-1:0] r1_layer_reg,
    input logic [                   2:0] r1_port_reg,
    input logic [        `KUF_LINKS-1:0] spatial_neighbour,
    input logic                          s0_valid,
    input logic [                   1:0] s0_source,
    input logic                          outputs_free,
    input logic                          s1_write,
    input logic [       `KUF_WORD_W-1:0] word,
    input logic [       `KUF_WORD_W-1:0] write_word
);

  localparam [1:0] SOURCE_LOAD = 2'd0;
  localparam [`KUF_CMD_W-1:0] CMD_UNUSED = 3'd3;
  localparam GROWTH_LSB = `KUF_W_GROWTH_LSB;
  localparam FULL_LSB = `KUF_W_FULL_LSB;
  localparam UP_FULL = `KUF_W_FULL_LSB + `KUF_PORT_UP;
  localparam PARITY = `KUF_W_PARITY;
  localparam [1:0] SOURCE_MESSAGE = 2'd2;
  localparam [1:0] SOURCE_SCAN = 2'd3;
  localparam WORD_W = `KUF_WORD_W;

  // Contact state (set by PEEL, cleared by LOAD) and GROW phase. A job
  // reaches stage 1 the cycle after its pick, so the flags of contact jobs
  // and GROW scans are delayed by one.
  logic contact;
  logic contact_job;
  logic growing;
  logic grow_scan;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      contact <= 1'b0;
      contact_job <= 1'b0;
      growing <= 1'b0;
      grow_scan <= 1'b0;
    end else begin
      if (cmd_valid && cmd_code == `KUF_CMD_PEEL) begin
        contact <= 1'b1;
      end else if (cmd_valid && cmd_code == `KUF_CMD_LOAD) begin
        contact <= 1'b0;
      end
      if (cmd_valid && cmd_code != CMD_UNUSED) begin
        growing <= cmd_code == `KUF_CMD_GROW;
      end
      contact_job <= contact && load_valid;
      grow_scan <= growing && s0_valid && s0_source == SOURCE_SCAN;
    end
  end

  wire load_job = r1_source_reg == SOURCE_LOAD && !contact_job;

  // ROOT pushes between the layers of this tile
  wire root_push = s1_write && r1_source_reg == SOURCE_MESSAGE && message_kind == `KUF_KIND_ROOT;
  wire push_from_below = root_push && r1_port_reg == `KUF_PORT_DOWN;
  wire push_from_above = root_push && r1_port_reg == `KUF_PORT_UP;
  logic [LAYERS-1:0] upper_finds;
  logic [LAYERS-1:0] lower_finds;

  // Root, growth and full monotonicity between loads, on the store itself. The previous values
  // are kept in local registers because the store may take stray writes in the
  // first reset cycle, before the pipeline valid bit is cleared.
  logic reset_done;

  always_ff @(posedge clk) begin
    reset_done <= rst_n;
  end

  genvar layer;
  generate
    for (layer = 0; layer < LAYERS; layer = layer + 1) begin : g_layer
      wire [`KUF_ID_W-1:0] root = store_flat[layer*`KUF_WORD_W+`KUF_W_ROOT_LSB+:`KUF_ID_W];
      wire [`KUF_GROWTH_W-1:0] growth = store_flat[layer*`KUF_WORD_W+GROWTH_LSB+:`KUF_GROWTH_W];
      wire [`KUF_FULL_W-1:0] full = store_flat[layer*`KUF_WORD_W+FULL_LSB+:`KUF_FULL_W];
      wire [WORD_W-1:0] stored = store_flat[layer*WORD_W+:WORD_W];
      wire load_write = layer_write[layer] && load_job;
      logic [WORD_W-1:0] stored_before;
      logic written_before;
      logic [`KUF_ID_W-1:0] root_before;
      logic [`KUF_GROWTH_W-1:0] growth_before;
      logic [`KUF_FULL_W-1:0] full_before;
      logic loaded_before;

      always_ff @(posedge clk) begin
        root_before   <= root;
        growth_before <= growth;
        full_before   <= full;
        loaded_before <= load_write;
        stored_before <= stored;
        written_before <= layer_write[layer];
      end

      // Busy included, a word changes only through its own layer write
      a_word_written :
      assert property (@(posedge clk) disable iff (!rst_n)
          reset_done && !written_before |-> stored == stored_before)
      else $error("tile: layer %0d went from %06x to %06x without a write", layer, stored_before,
                  stored);

      a_root_monotonic :
      assert property (@(posedge clk) disable iff (!rst_n)
          reset_done && !loaded_before |-> root <= root_before)
      else $error("tile: root of layer %0d rose from %0d to %0d", layer, root_before, root);

      a_growth_monotonic :
      assert property (@(posedge clk) disable iff (!rst_n)
          reset_done && !loaded_before |-> growth >= growth_before)
      else $error("tile: growth of layer %0d fell from %0d to %0d", layer, growth_before, growth);

      a_full_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          reset_done && !loaded_before |-> (full_before & ~full) == '0)
      else $error("tile: full bits of layer %0d went from %02x to %02x", layer, full_before, full);

      // Time edge to the layer above, found newly full in MERGE. Its one bit
      // is kept here, so a find by the upper layer is remembered until LOAD to
      // tell it from a find by this layer on the upper layer's push.
      if (layer + 1 < LAYERS) begin : g_time
        wire [`KUF_GROWTH_W-1:0] above_growth =
            store_flat[(layer+1)*WORD_W+GROWTH_LSB+:`KUF_GROWTH_W];
        wire reached = {1'b0, growth} + {1'b0, above_growth} >= {1'b0, time_weight};
        logic found_above;

        always_ff @(posedge clk) begin
          if (!rst_n || load_write) begin
            found_above <= 1'b0;
          end else if (upper_finds[layer]) begin
            found_above <= 1'b1;
          end
        end

        assign upper_finds[layer] = push_from_below && int'(r1_layer_reg) == layer + 1 && reached &&
            !full[`KUF_PORT_UP];
        assign lower_finds[layer] = push_from_above && int'(r1_layer_reg) == layer && !found_above &&
            !word[UP_FULL] && write_word[UP_FULL];
      end else begin : g_top
        assign upper_finds[layer] = 1'b0;
        assign lower_finds[layer] = 1'b0;
      end
    end
  endgenerate

  a_update_root :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_write && !load_job |->
      write_word[`KUF_W_ROOT_MSB:`KUF_W_ROOT_LSB] <= word[`KUF_W_ROOT_MSB:`KUF_W_ROOT_LSB])
  else $error("tile: update raised a root");

  // Growth moves by one step at most, and only in GROW scans
  wire [`KUF_GROWTH_W-1:0] word_growth = word[`KUF_W_GROWTH_MSB:`KUF_W_GROWTH_LSB];
  wire [`KUF_GROWTH_W-1:0] write_growth = write_word[`KUF_W_GROWTH_MSB:`KUF_W_GROWTH_LSB];

  a_update_growth :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_write && !load_job |->
      write_growth == word_growth ||
      (r1_source_reg == SOURCE_SCAN && {1'b0, write_growth} == {1'b0, word_growth} + 1'b1))
  else $error("tile: update moved growth from %0d to %0d", word_growth, write_growth);

  a_update_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_write && !load_job |->
      (word[`KUF_W_FULL_MSB:`KUF_W_FULL_LSB] & ~write_word[`KUF_W_FULL_MSB:`KUF_W_FULL_LSB]) == '0)
  else $error("tile: update cleared a full bit");

  // GROW scans: a vertex still odd grows by one (held at the maximum), one
  // whose parity a toggle cleared only turns busy
  wire [`KUF_GROWTH_W-1:0] grown =
      word_growth == `KUF_GROWTH_MAX ? word_growth : word_growth + 1'b1;

  a_grow_scan :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_write && grow_scan |->
      !word[`KUF_W_BUSY] && write_word[`KUF_W_BUSY] &&
      write_growth == (word[PARITY] ? grown : word_growth) &&
      write_word[`KUF_W_ROOT_MSB:`KUF_W_ROOT_LSB] == word[`KUF_W_ROOT_MSB:`KUF_W_ROOT_LSB] &&
      write_word[`KUF_W_DEFECT] == word[`KUF_W_DEFECT] &&
      (word[PARITY] || write_word[`KUF_W_FULL_MSB:`KUF_W_FULL_LSB] ==
       word[`KUF_W_FULL_MSB:`KUF_W_FULL_LSB]) &&
      (word[PARITY] || !write_word[PARITY]))
  else $error("tile: GROW scan wrote %06x over %06x", write_word, word);

  c_grow_scan_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) s1_write && grow_scan && !word[PARITY]);

  // An ODD message or push sets parity on a vertex with parity and busy both
  // clear, and changes nothing else
  wire odd_receive = s1_write && r1_source_reg == SOURCE_MESSAGE &&
      message_kind == `KUF_KIND_ODD;

  a_odd_receive :
  assert property (@(posedge clk) disable iff (!rst_n)
      odd_receive |->
      ((write_word ^ word) & ~(WORD_W'(1) << PARITY)) == '0 &&
      (write_word[PARITY] == word[PARITY] || (!word[PARITY] && !word[`KUF_W_BUSY])))
  else $error("tile: ODD receiver wrote %06x over %06x", write_word, word);

  c_odd_receive_set :
  cover property (@(posedge clk) disable iff (!rst_n)
      odd_receive && !word[PARITY] && write_word[PARITY]);

  c_odd_receive_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      odd_receive && !word[PARITY] && word[`KUF_W_BUSY]);

  wire [7:0] write_full = {3'b000, write_word[`KUF_W_FULL_MSB:`KUF_W_FULL_LSB]};

  // A root taken from a message crosses a full edge. The down edge's bit is
  // set in the layer below by the push that answers, so it is not checked here.
  a_root_over_full_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_write && r1_source_reg == SOURCE_MESSAGE && r1_port_reg < `KUF_PORT_DOWN &&
      write_word[`KUF_W_ROOT_MSB:`KUF_W_ROOT_LSB] != word[`KUF_W_ROOT_MSB:`KUF_W_ROOT_LSB] |->
      write_full[r1_port_reg])
  else $error("tile: root taken over port %0d, which is not full", r1_port_reg);

  a_odd_over_full_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      odd_receive && r1_port_reg < `KUF_PORT_DOWN && !word[PARITY] && write_word[PARITY] |->
      write_full[r1_port_reg])
  else $error("tile: odd flag taken over port %0d, which is not full", r1_port_reg);

  // A contact job writes the boundary contact into parity and keeps the rest
  a_contact_parity_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_write && contact_job |-> ((write_word ^ word) & ~(WORD_W'(1) << PARITY)) == '0)
  else $error("tile: contact job wrote %06x over %06x", write_word, word);

  c_contact_set :
  cover property (@(posedge clk) disable iff (!rst_n)
      s1_write && contact_job && write_word[PARITY] && !word[`KUF_W_BUSY]);

  c_contact_on_marked :
  cover property (@(posedge clk) disable iff (!rst_n)
      s1_write && contact_job && write_word[PARITY] && word[`KUF_W_BUSY]);

  c_growth_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      s1_write && r1_source_reg == SOURCE_SCAN && word_growth == `KUF_GROWTH_MAX &&
      word[`KUF_W_PARITY]);

  // LOAD sets the up bit from the time-erasure bit wherever the vertex has an
  // up port, the open time boundary included, and busy with any erased port
  wire top_layer = {1'b0, r1_layer_reg} + 1'b1 == {1'b0, cfg_layers};
  wire up_port = cfg_time_edges && row_code && column_code && !(top_layer && cfg_final);
  wire load_update = s1_write && load_job;

  a_load_up_erasure :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_update |-> write_word[UP_FULL] == (load_time_bit && up_port))
  else $error("tile: LOAD of layer %0d wrote up bit %0d from time erasure %0d", r1_layer_reg,
              write_word[UP_FULL], load_time_bit);

  a_load_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_update |-> write_word[`KUF_W_BUSY] == (write_word[`KUF_W_FULL_MSB:`KUF_W_FULL_LSB] != '0))
  else $error("tile: LOAD wrote %06x, busy does not follow the erased ports", write_word);

  c_load_up_neighbour :
  cover property (@(posedge clk) disable iff (!rst_n) load_update && write_word[UP_FULL] && !top_layer);

  c_load_up_open :
  cover property (@(posedge clk) disable iff (!rst_n) load_update && write_word[UP_FULL] && top_layer);

  c_load_up_only :
  cover property (@(posedge clk) disable iff (!rst_n)
      load_update && write_word[`KUF_W_FULL_MSB:`KUF_W_FULL_LSB] == (1 << `KUF_PORT_UP));

  c_load_up_no_port :
  cover property (@(posedge clk) disable iff (!rst_n) load_update && load_time_bit && !up_port);

  c_contact_time_bit :
  cover property (@(posedge clk) disable iff (!rst_n) s1_write && contact_job && load_time_bit);

  // Environment rules
  a_load_access_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_valid && acc_valid))
  else $error("tile: load and access in the same cycle");

  a_peel_command_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_code == `KUF_CMD_PEEL |-> !r1_valid_reg)
  else $error("tile: PEEL command while the pipeline is busy");

  // The response takes root and growth from the message register, so a read
  // must find it free and no growth scan about to fill it. A contact job in
  // stage 1 sends nothing, and the read loads the register after it.
  wire read_target = acc_valid && acc_row_own && acc_slot_own &&
      (acc_op == `KUF_ACC_READ || acc_op == `KUF_ACC_READ_MARK);

  a_read_outputs_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_target |-> outputs_free && !(r1_valid_reg && r1_source_reg == SOURCE_SCAN && !contact_job))
  else $error("tile: read taken with a message, push or token pending");

  a_access_one_row :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid |-> $onehot0(
      {acc_row_north, acc_row_own, acc_row_south}
  ))
  else $error("tile: access selects more than one row");

  // Outputs
  a_send_neighbour_only :
  assert property (@(posedge clk) disable iff (!rst_n) (lo_req & ~spatial_neighbour) == '0)
  else $error("tile: message on a port that is not a neighbour port");

  a_scan_outputs_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      s0_valid && s0_source == SOURCE_SCAN |-> outputs_free)
  else $error("tile: scan started with an output register occupied");

  a_message_loaded_layer :
  assert property (@(posedge clk) disable iff (!rst_n)
      r1_valid_reg && r1_source_reg == SOURCE_MESSAGE |-> r1_layer_reg < cfg_layers)
  else $error("tile: message for layer %0d outside the window", r1_layer_reg);

  a_token_root :
  assert property (@(posedge clk) disable iff (!rst_n) tok_valid |-> tok_root != '0)
  else $error("tile: token for the boundary");

  a_token_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tok_valid && !tok_ready |=> tok_valid && $stable(
      tok_root
  ))
  else $error("tile: token withdrawn or changed before it was taken");

  c_token :
  cover property (@(posedge clk) disable iff (!rst_n) tok_valid && tok_ready);

  // The lower layer's push makes the upper layer find the time edge newly full
  c_new_time_edge_upper :
  cover property (@(posedge clk) disable iff (!rst_n) |upper_finds);

  // The upper layer's push makes the lower layer set the bit, unfound before
  c_new_time_edge_lower :
  cover property (@(posedge clk) disable iff (!rst_n) |lower_finds);

endmodule

bind kuf_tile kuf_tile_checker #(
    .LAYERS(LAYERS)
) u_tile_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .load_valid       (load_valid),
    .acc_valid        (acc_valid),
    .acc_op           (acc_op),
    .acc_row_north    (acc_row_north),
    .acc_row_own      (acc_row_own),
    .acc_row_south    (acc_row_south),
    .acc_slot_own     (acc_slot_own),
    .cmd_valid        (cmd_valid),
    .cmd_code         (cmd_code),
    .cfg_layers       (cfg_layers),
    .cfg_final        (cfg_final),
    .cfg_time_edges   (cfg_time_edges),
    .row_code         (row_code),
    .column_code      (column_code),
    .load_time_bit    (r1_root_reg[`KUF_LINKS+1]),
    .time_weight      (cfg_weights[`KUF_CLASS_TIME*`KUF_WEIGHT_W+:`KUF_WEIGHT_W]),
    .lo_req           (lo_req),
    .tok_valid        (tok_valid),
    .tok_root         (tok_root),
    .tok_ready        (tok_ready),
    .store_flat       (store_flat),
    .layer_write      (layer_write),
    .r1_valid_reg     (r1_valid_reg),
    .r1_source_reg    (r1_source_reg),
    .message_kind     (r1_kind_reg[0]),
    .r1_layer_reg     (r1_layer_reg),
    .r1_port_reg      (r1_port_reg),
    .spatial_neighbour(spatial_neighbour),
    .s0_valid         (s0_valid),
    .s0_source        (s0_source),
    .outputs_free     (outputs_free),
    .s1_write         (s1_write),
    .word             (word),
    .write_word       (write_word)
);
