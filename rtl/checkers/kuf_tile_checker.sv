// Vertex tile checker

`include "kuf_defs.vh"

module kuf_tile_checker #(
    parameter LAYERS = `KUF_LAYERS
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          load_valid,
    input logic                          acc_valid,
    input logic                          acc_row_north,
    input logic                          acc_row_own,
    input logic                          acc_row_south,
    input logic                          cmd_valid,
    input logic [        `KUF_CMD_W-1:0] cmd_code,
    input logic [      `KUF_LAYER_W-1:0] cfg_layers,
    input logic [        `KUF_LINKS-1:0] lo_req,
    input logic                          tok_valid,
    input logic [         `KUF_ID_W-1:0] tok_root,
    input logic                          tok_ready,
    input logic [LAYERS*`KUF_WORD_W-1:0] store_flat,
    input logic [            LAYERS-1:0] layer_write,
    input logic                          r1_valid_reg,
    input logic [                   1:0] r1_source_reg,
    input logic [      `KUF_LAYER_W-1:0] r1_layer_reg,
    input logic [        `KUF_LINKS-1:0] spatial_neighbour,
    input logic                          s0_valid,
    input logic [                   1:0] s0_source,
    input logic                          outputs_free,
    input logic                          s1_write,
    input logic [       `KUF_WORD_W-1:0] word,
    input logic [       `KUF_WORD_W-1:0] write_word
);

  localparam [1:0] SOURCE_LOAD = 2'd0;
  localparam [1:0] SOURCE_MESSAGE = 2'd2;
  localparam [1:0] SOURCE_SCAN = 2'd3;

  // Root monotonicity between loads, on the store itself. The previous values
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
      wire load_write = layer_write[layer] && r1_source_reg == SOURCE_LOAD;
      logic [`KUF_ID_W-1:0] root_before;
      logic loaded_before;

      always_ff @(posedge clk) begin
        root_before   <= root;
        loaded_before <= load_write;
      end

      a_root_monotonic :
      assert property (@(posedge clk) disable iff (!rst_n)
          reset_done && !loaded_before |-> root <= root_before)
      else $error("tile: root of layer %0d rose from %0d to %0d", layer, root_before, root);
    end
  endgenerate

  a_update_root :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_write && r1_source_reg != SOURCE_LOAD |->
      write_word[`KUF_W_ROOT_MSB:`KUF_W_ROOT_LSB] <= word[`KUF_W_ROOT_MSB:`KUF_W_ROOT_LSB])
  else $error("tile: update raised a root");

  // Environment rules
  a_load_access_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_valid && acc_valid))
  else $error("tile: load and access in the same cycle");

  a_column_command_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && (cmd_code == `KUF_CMD_ODD || cmd_code == `KUF_CMD_PEEL) |-> !r1_valid_reg)
  else $error("tile: ODD or PEEL command while the pipeline is busy");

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

endmodule

bind kuf_tile kuf_tile_checker #(
    .LAYERS(LAYERS)
) u_tile_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .load_valid       (load_valid),
    .acc_valid        (acc_valid),
    .acc_row_north    (acc_row_north),
    .acc_row_own      (acc_row_own),
    .acc_row_south    (acc_row_south),
    .cmd_valid        (cmd_valid),
    .cmd_code         (cmd_code),
    .cfg_layers       (cfg_layers),
    .lo_req           (lo_req),
    .tok_valid        (tok_valid),
    .tok_root         (tok_root),
    .tok_ready        (tok_ready),
    .store_flat       (store_flat),
    .layer_write      (layer_write),
    .r1_valid_reg     (r1_valid_reg),
    .r1_source_reg    (r1_source_reg),
    .r1_layer_reg     (r1_layer_reg),
    .spatial_neighbour(spatial_neighbour),
    .s0_valid         (s0_valid),
    .s0_source        (s0_source),
    .outputs_free     (outputs_free),
    .s1_write         (s1_write),
    .word             (word),
    .write_word       (write_word)
);
