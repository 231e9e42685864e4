// Peeling engine checker

`include "kuf_defs.vh"

module kuf_peel_checker #(
    parameter TILES       = `KUF_SIZE_TILES(`KUF_MAX_DISTANCE),
    parameter LAYERS      = `KUF_SIZE_LAYERS(`KUF_MAX_WINDOW),
    parameter ACC_LATENCY = 10,
    parameter MIN_DEPTH   = 4,
    parameter CREDITS     = 4,
    parameter INDEX_W     = 13
) (
    input logic clk,
    input logic rst_n,

    input logic                    start,
    input logic [`KUF_LAYER_W-1:0] start_layers,
    input logic [`KUF_LAYER_W-1:0] start_commit_layers,
    input logic                    done,

    input logic                     acc_valid,
    input logic [`KUF_ACC_OP_W-1:0] acc_op,
    input logic                     resp_valid,

    input logic                    contact_valid,
    input logic [`KUF_LAYER_W-1:0] contact_layer,

    input logic                    min_mode,
    input logic                    min_valid,
    input logic [`KUF_LAYER_W-1:0] min_layer,
    input logic [ `KUF_TILE_W-1:0] min_tile,

    input logic                          edge_valid,
    input logic                          edge_ready,
    input logic                          edge_end,
    input logic [      `KUF_LAYER_W-1:0] edge_layer,
    input logic [       `KUF_TILE_W-1:0] edge_tile,
    input logic [$clog2(`KUF_PORTS)-1:0] edge_port,
    input logic                          cluster,

    input logic                    list_push,
    input logic                    gather_push,
    input logic [`KUF_LAYER_W-1:0] list_push_layer,
    input logic [ `KUF_TILE_W-1:0] list_push_tile,
    input logic                    min_sample,
    input logic [  `KUF_PORTS-1:0] resp_boundary_grown,
    input logic [     INDEX_W-1:0] tail_reg,
    input logic [     INDEX_W-1:0] head_reg,
    input logic [     INDEX_W-1:0] issue_reg,
    input logic [     INDEX_W-1:0] resp_reg
);

  localparam VERTICES = LAYERS * TILES;
  localparam SETTLED = ACC_LATENCY + MIN_DEPTH;
  localparam CONTACT_SETTLED = ACC_LATENCY + MIN_DEPTH + 2;

  logic                    busy;
  logic [    VERTICES-1:0] listed;
  logic [            15:0] mark_age;
  logic [            15:0] mode_age;
  logic [            15:0] contact_age;
  logic                    contacted;
  logic [`KUF_LAYER_W-1:0] layers;
  logic [`KUF_LAYER_W-1:0] commit_layers;
  logic                    prev_mode;
  logic                    read_issue;
  logic                    mark_issue;
  logic [ ACC_LATENCY-1:0] read_history;
  int                      push_id;

  assign read_issue = acc_valid && ((acc_op == `KUF_ACC_READ) || (acc_op == `KUF_ACC_READ_MARK));
  assign mark_issue = acc_valid && ((acc_op == `KUF_ACC_MARK) || (acc_op == `KUF_ACC_READ_MARK));
  assign push_id = int'(list_push_layer) * TILES + int'(list_push_tile);

  // Window, listing and settle bookkeeping
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      listed <= '0;
      mark_age <= '1;
      mode_age <= '1;
      contact_age <= '1;
      contacted <= 1'b0;
      prev_mode <= `KUF_MIN_DEFECT;
      read_history <= '0;
    end else begin
      read_history <= {read_history[ACC_LATENCY-2:0], read_issue};
      if (start) begin
        busy <= 1'b1;
        listed <= '0;
        contacted <= 1'b0;
        layers <= start_layers;
        commit_layers <= start_commit_layers;
      end else if (done) begin
        busy <= 1'b0;
      end
      if (list_push && push_id < VERTICES) begin
        listed[push_id] <= 1'b1;
      end
      if (mark_issue) begin
        mark_age <= '0;
      end else if (mark_age != '1) begin
        mark_age <= mark_age + 1'b1;
      end
      if (contact_valid) begin
        contact_age <= 16'd1;
      end else if (contact_age != '1) begin
        contact_age <= contact_age + 1'b1;
      end
      if (contact_valid && contact_layer == layers - 1'b1) begin
        contacted <= 1'b1;
      end
      prev_mode <= min_mode;
      if (min_mode != prev_mode) begin
        mode_age <= '0;
      end else if (mode_age != '1) begin
        mode_age <= mode_age + 1'b1;
      end
    end
  end

  // Window protocol
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> !acc_valid && !contact_valid && !edge_valid);
  a_done_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> $past(
      edge_valid && edge_ready && edge_end
  ));
  a_end_then_done :
  assert property (@(posedge clk) disable iff (!rst_n) edge_valid && edge_ready && edge_end |=> done);
  a_cluster_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cluster |=> !cluster);

  // Edge handshake
  a_edge_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      edge_valid && !edge_ready |=> edge_valid && $stable(
      edge_end
  ) && $stable(
      edge_layer
  ) && $stable(
      edge_tile
  ) && $stable(
      edge_port
  ));
  a_edge_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      edge_valid && !edge_end |-> edge_layer < layers && int'(edge_tile) < TILES && int'(edge_port) < `KUF_PORTS);
  a_end_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      edge_valid && edge_end |-> edge_layer == '0 && edge_tile == '0 && edge_port == '0);

  // Accesses and responses
  a_resp_latency :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid == read_history[ACC_LATENCY-1]);
  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_reg <= resp_reg && resp_reg <= issue_reg && issue_reg <= tail_reg
      && int'(issue_reg) - int'(head_reg) <= CREDITS && int'(tail_reg) <= VERTICES + 1);

  // BFS list: no vertex listed twice in one window
  a_listed_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_push |-> push_id < VERTICES && !listed[push_id]);
  a_gather_grown :
  assert property (@(posedge clk) disable iff (!rst_n) gather_push |-> resp_boundary_grown != '0);

  // Contact pass: layers 0 to the top one on consecutive cycles, alone on the bus
  a_contact_alone :
  assert property (@(posedge clk) disable iff (!rst_n) contact_valid |-> !acc_valid);
  a_contact_range :
  assert property (@(posedge clk) disable iff (!rst_n) contact_valid |-> contact_layer < layers);
  a_contact_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      contact_valid && !$past(contact_valid) |-> contact_layer == '0);
  a_contact_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      contact_valid && $past(contact_valid) |-> contact_layer == $past(contact_layer) + 1'b1);
  a_contact_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      contact_valid && contact_layer + 1'b1 < layers |=> contact_valid);

  // Boundary samples only after this window's contact pass has settled, with
  // the margin of a mark
  a_boundary_contacted :
  assert property (@(posedge clk) disable iff (!rst_n)
      min_sample && min_mode == `KUF_MIN_BOUNDARY |-> contacted);
  a_boundary_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      min_sample && min_mode == `KUF_MIN_BOUNDARY |-> int'(contact_age) >= CONTACT_SETTLED);

  c_contact_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      contact_valid && contact_layer == layers - 1'b1 && layers > 1);

  // Min tree sampled only with every mark and mode change settled
  a_sample_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      min_sample |-> int'(mark_age) >= SETTLED && int'(mode_age) >= SETTLED);
  a_sample_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      min_sample && min_valid && min_mode == `KUF_MIN_DEFECT |-> min_layer < commit_layers);
  a_sample_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      min_sample && min_valid |-> min_layer < layers && int'(min_tile) < TILES);
  a_gather_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
      min_sample && !min_valid && min_mode == `KUF_MIN_BOUNDARY |-> tail_reg > 1);

endmodule

bind kuf_peel kuf_peel_checker #(
    .TILES      (TILES),
    .LAYERS     (`KUF_SIZE_LAYERS(MAX_WINDOW)),
    .ACC_LATENCY(ACC_LATENCY),
    .MIN_DEPTH  (MIN_DEPTH),
    .CREDITS    (CREDITS),
    .INDEX_W    (INDEX_W)
) u_peel_checker (.*);
