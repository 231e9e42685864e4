// Commit unit checker

`include "kuf_defs.vh"

module kuf_commit_checker #(
    parameter MAX_DISTANCE = `KUF_MAX_DISTANCE,
    parameter MAX_WINDOW   = `KUF_MAX_WINDOW
) (
    input logic clk,
    input logic rst_n,

    input logic                     desc_valid,
    input logic                     desc_ready,
    input logic [`KUF_STREAM_W-1:0] desc_stream,
    input logic [ `KUF_BASIS_W-1:0] desc_basis,
    input logic                     desc_last_basis,
    input logic [   `KUF_SEQ_W-1:0] desc_first_seq,
    input logic [ `KUF_LAYER_W-1:0] desc_layers,
    input logic [ `KUF_LAYER_W-1:0] desc_commit_layers,
    input logic                     desc_final,
    input logic                     desc_first_of_run,
    input logic [  `KUF_DIST_W-1:0] desc_distance,
    input logic                     desc_logical,
    input logic                     desc_corr,

    input logic                          edge_valid,
    input logic                          edge_ready,
    input logic                          edge_end,
    input logic [      `KUF_LAYER_W-1:0] edge_layer,
    input logic [       `KUF_TILE_W-1:0] edge_tile,
    input logic [$clog2(`KUF_PORTS)-1:0] edge_port,

    input logic                                          wb_valid,
    input logic                                          wb_ready,
    input logic [                     `KUF_STREAM_W-1:0] wb_stream,
    input logic [`KUF_SIZE_ROUND_SLOT_W(MAX_WINDOW)-1:0] wb_slot,
    input logic [                      `KUF_BASIS_W-1:0] wb_basis,
    input logic                                          wb_large,
    input logic                                          wb_none,
    input logic [     `KUF_SIZE_TILES(MAX_DISTANCE)-1:0] wb_toggle,

    input logic                                         rec_valid,
    input logic                                         rec_ready,
    input logic [                    `KUF_STREAM_W-1:0] rec_stream,
    input logic                                         rec_basis,
    input logic                                         rec_last_basis,
    input logic [                       `KUF_SEQ_W-1:0] rec_seq,
    input logic                                         rec_logical,
    input logic [                      `KUF_DIST_W-1:0] rec_distance,
    input logic [`KUF_SIZE_DATA_BITS(MAX_DISTANCE)-1:0] rec_mask,
    input logic                                         rec_flip,
    input logic                                         rec_obs,

    input logic                                         mark_rd_valid,
    input logic [                     `KUF_LAYER_W-1:0] mark_rd_layer,
    input logic                                         mark_rd_last,
    input logic [`KUF_SIZE_DATA_BITS(MAX_DISTANCE)-1:0] mark_rd_data,
    input logic                                         marks_ready,

    input logic [                                               1:0] desc_count_reg,
    input logic                                                      window_start,
    input logic [                                 `KUF_STREAM_W-1:0] head_stream,
    input logic                                                      head_last_basis,
    input logic [                                   `KUF_DIST_W-1:0] head_distance,
    input logic [                                  `KUF_LAYER_W-1:0] head_layers,
    input logic [                                  `KUF_LAYER_W-1:0] head_commit_layers,
    input logic                                                      head_final,
    input logic                                                      e1_valid_reg,
    input logic                                                      e1_end_reg,
    input logic                                                      e1_advance,
    input logic                                                      e1_keep,
    input logic                                                      e2_valid_reg,
    input logic                                                      edges_done,
    input logic                                                      read_due,
    input logic                                                      ram_ce,
    input logic                                                      ram_we,
    input logic [                 $clog2(`KUF_SIZE_LAYERS(MAX_WINDOW))-1:0] ram_addr,
    input logic                                                      win_corr_reg,
    input logic                                                      e1_spatial,
    input logic                                                      e1_down,
    input logic [                                  `KUF_LAYER_W-1:0] e1_layer_reg,
    input logic [                                   `KUF_DIST_W-1:0] array_a,
    input logic [                                   `KUF_DIST_W-1:0] array_b,
    input logic [                                  `KUF_LAYER_W-1:0] win_layers_reg,
    input logic [                                   `KUF_DIST_W-1:0] win_distance_reg,
    input logic [                                  `KUF_LAYER_W-1:0] win_commit_layers_reg,
    input logic [                                 `KUF_STREAM_W-1:0] win_stream_reg,
    input logic                                                      win_z,
    input logic                                                      rec_fire,
    input logic [`KUF_STREAMS*`KUF_SIZE_DATA_BITS(MAX_DISTANCE)-1:0] frame_x_flat,
    input logic [`KUF_STREAMS*`KUF_SIZE_DATA_BITS(MAX_DISTANCE)-1:0] frame_z_flat
);

  localparam DATA_BITS = `KUF_SIZE_DATA_BITS(MAX_DISTANCE);
  localparam RAM_ADDR_W = $clog2(`KUF_SIZE_LAYERS(MAX_WINDOW));

  // Handshakes hold
  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && !desc_ready |=> desc_valid &&
      $stable(
      {desc_stream, desc_basis, desc_last_basis, desc_first_seq, desc_layers,
               desc_commit_layers, desc_final, desc_first_of_run, desc_distance, desc_logical,
               desc_corr}
  ));

  a_edge_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      edge_valid && !edge_ready |=> edge_valid && $stable(
      {edge_end, edge_layer, edge_tile, edge_port}
  ));

  a_wb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_valid && !wb_ready |=> wb_valid &&
      $stable(
      {wb_stream, wb_slot, wb_basis, wb_large, wb_none, wb_toggle}
  ));

  // A record offered and not taken stays offered, unless a mark read in that
  // cycle displaced its row. It then comes back once its row has been read
  // again, and its fields never change until it is taken.
  localparam REC_FIELDS_W = `KUF_STREAM_W + `KUF_SEQ_W + `KUF_DIST_W + DATA_BITS + 5;

  logic [REC_FIELDS_W-1:0] rec_fields;
  logic [REC_FIELDS_W-1:0] rec_fields_reg;
  logic                    rec_owed_reg;

  assign rec_fields = {
    rec_stream,
    rec_basis,
    rec_last_basis,
    rec_seq,
    rec_logical,
    rec_distance,
    rec_mask,
    rec_flip,
    rec_obs
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_owed_reg <= 1'b0;
    end else if (rec_valid && rec_ready) begin
      rec_owed_reg <= 1'b0;
    end else if (rec_valid) begin
      rec_owed_reg <= 1'b1;
      rec_fields_reg <= rec_fields;
    end
  end

  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && !rec_ready && !mark_rd_valid |=> rec_valid);

  a_rec_same :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && rec_owed_reg |-> rec_fields == rec_fields_reg);

  a_rec_return :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_owed_reg && !rec_valid && !mark_rd_valid |=> rec_valid);

  // Descriptor FIFO bounds
  a_desc_count :
  assert property (@(posedge clk) disable iff (!rst_n) desc_count_reg <= 2'd2);

  // Window shape
  a_window_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_start |-> head_layers != '0 && head_layers <= MAX_WINDOW &&
      head_commit_layers <= head_layers &&
      (head_final ? head_commit_layers == head_layers : head_commit_layers < head_layers));

  a_basis :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid |-> desc_basis == `KUF_BASIS_X || desc_basis == `KUF_BASIS_Z);

  // Z is the last basis, alone or after X
  a_z_last_basis :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && desc_basis == `KUF_BASIS_Z |-> desc_last_basis);

  // Every record of a window carries the window's last-basis mark
  logic window_last_basis_reg;

  always_ff @(posedge clk) begin
    if (window_start) window_last_basis_reg <= head_last_basis;
  end

  a_rec_last_basis :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid |-> rec_last_basis == window_last_basis_reg);

  c_record_not_last :
  cover property (@(posedge clk) disable iff (!rst_n) rec_valid && rec_ready && !rec_last_basis);

  a_small_streams :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_start && head_stream != '0 |-> head_distance <= `KUF_SMALL_DIST_MAX);

  // Edges lie in the window and spatial edges in the code
  a_edge_layer :
  assert property (@(posedge clk) disable iff (!rst_n)
      e1_valid_reg && !e1_end_reg |-> e1_layer_reg < win_layers_reg &&
      !(e1_down && e1_layer_reg == '0));

  a_edge_in_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      e1_valid_reg && !e1_end_reg && e1_spatial |->
      array_a < win_distance_reg && array_b < win_distance_reg);

  // Running observable equals the frame parity over the support
  function automatic logic [DATA_BITS-1:0] support(input logic [`KUF_DIST_W-1:0] distance,
                                                   input logic basis);
    logic [DATA_BITS-1:0] bits;
    bits = '0;
    for (int k = 0; k < MAX_DISTANCE; k++) begin
      if (k < distance) begin
        if (basis) bits[k] = 1'b1;
        else bits[k*distance] = 1'b1;
      end
    end
    return bits;
  endfunction

  logic [DATA_BITS-1:0] frame_now;
  assign frame_now = win_z ? frame_x_flat[win_stream_reg*DATA_BITS+:DATA_BITS] :
      frame_z_flat[win_stream_reg*DATA_BITS+:DATA_BITS];

  a_observable :
  assert property (@(posedge clk) disable iff (!rst_n) rec_fire |=> $past(
      rec_obs
  ) == ^(frame_now & support(
      win_distance_reg, win_z
  )));

  a_flip :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid |-> rec_flip == ^(rec_mask & support(
      rec_distance, rec_basis
  )));

  a_mask_in_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid |-> (rec_mask >> ({5'd0, rec_distance} * {5'd0, rec_distance})) == '0);

  // One write-back and exactly the commit layers as records per window
  logic                  seen_window_reg;
  logic [`KUF_LAYER_W:0] rec_count_reg;
  logic [           1:0] wb_count_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_window_reg <= 1'b0;
      rec_count_reg <= '0;
      wb_count_reg <= '0;
    end else if (window_start) begin
      seen_window_reg <= 1'b1;
      rec_count_reg <= '0;
      wb_count_reg <= '0;
    end else begin
      if (rec_valid && rec_ready) rec_count_reg <= rec_count_reg + 1'b1;
      if (wb_valid && wb_ready) wb_count_reg <= wb_count_reg + 1'b1;
    end
  end

  a_records_per_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_start && seen_window_reg |->
      rec_count_reg == {1'b0, win_commit_layers_reg} && wb_count_reg == 2'd1);

  c_restart_window :
  cover property (@(posedge clk) disable iff (!rst_n) desc_valid && desc_ready && desc_first_of_run);

  // Correlation needs basis both, so a correlated X window is never the last basis
  a_corr_both :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && desc_corr && desc_basis == `KUF_BASIS_X |-> !desc_last_basis);

  // Marks are kept from the fold of a correlated X window's end beat to the
  // last mark read
  logic marks_end;
  logic marks_kept_reg;

  assign marks_end = edges_done && win_corr_reg && !win_z;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marks_kept_reg <= 1'b0;
    end else if (marks_end) begin
      marks_kept_reg <= 1'b1;
    end else if (mark_rd_valid && mark_rd_last) begin
      marks_kept_reg <= 1'b0;
    end
  end

  a_marks_ready :
  assert property (@(posedge clk) disable iff (!rst_n) marks_ready == marks_kept_reg);

  a_marks_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      marks_end || marks_kept_reg || marks_ready |-> !(ram_ce && ram_we));

  a_marks_no_start :
  assert property (@(posedge clk) disable iff (!rst_n) marks_ready |-> !window_start);

  a_mark_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) mark_rd_valid |-> marks_ready);

  a_mark_no_fold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_rd_valid |-> !e2_valid_reg && !(e1_advance && e1_keep && !e1_end_reg));

  a_mark_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_rd_valid |-> ram_ce && !ram_we && ram_addr == mark_rd_layer[RAM_ADDR_W-1:0]);

  a_mark_above_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_rd_valid && mark_rd_layer >= win_commit_layers_reg |=> mark_rd_data == '0);

  c_mark_meets_record :
  cover property (@(posedge clk) disable iff (!rst_n) mark_rd_valid && read_due);

  c_mark_output_held :
  cover property (@(posedge clk) disable iff (!rst_n) mark_rd_valid && rec_valid && !rec_ready);

  c_record_withdrawn :
  cover property (@(posedge clk) disable iff (!rst_n) rec_owed_reg && !rec_valid);

endmodule

bind kuf_commit kuf_commit_checker #(
    .MAX_DISTANCE(MAX_DISTANCE),
    .MAX_WINDOW  (MAX_WINDOW)
) u_commit_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .desc_valid           (desc_valid),
    .desc_ready           (desc_ready),
    .desc_stream          (desc_stream),
    .desc_basis           (desc_basis),
    .desc_last_basis      (desc_last_basis),
    .desc_first_seq       (desc_first_seq),
    .desc_layers          (desc_layers),
    .desc_commit_layers   (desc_commit_layers),
    .desc_final           (desc_final),
    .desc_first_of_run    (desc_first_of_run),
    .desc_distance        (desc_distance),
    .desc_logical         (desc_logical),
    .desc_corr            (desc_corr),
    .edge_valid           (edge_valid),
    .edge_ready           (edge_ready),
    .edge_end             (edge_end),
    .edge_layer           (edge_layer),
    .edge_tile            (edge_tile),
    .edge_port            (edge_port),
    .wb_valid             (wb_valid),
    .wb_ready             (wb_ready),
    .wb_stream            (wb_stream),
    .wb_slot              (wb_slot),
    .wb_basis             (wb_basis),
    .wb_large             (wb_large),
    .wb_none              (wb_none),
    .wb_toggle            (wb_toggle),
    .rec_valid            (rec_valid),
    .rec_ready            (rec_ready),
    .rec_stream           (rec_stream),
    .rec_basis            (rec_basis),
    .rec_last_basis       (rec_last_basis),
    .rec_seq              (rec_seq),
    .rec_logical          (rec_logical),
    .rec_distance         (rec_distance),
    .rec_mask             (rec_mask),
    .rec_flip             (rec_flip),
    .rec_obs              (rec_obs),
    .mark_rd_valid        (mark_rd_valid),
    .mark_rd_layer        (mark_rd_layer),
    .mark_rd_last         (mark_rd_last),
    .mark_rd_data         (mark_rd_data),
    .marks_ready          (marks_ready),
    .desc_count_reg       (desc_count_reg),
    .window_start         (window_start),
    .head_stream          (head_stream),
    .head_last_basis      (head_last_basis),
    .head_distance        (head_distance),
    .head_layers          (head_layers),
    .head_commit_layers   (head_commit_layers),
    .head_final           (head_final),
    .e1_valid_reg         (e1_valid_reg),
    .e1_end_reg           (e1_end_reg),
    .e1_advance           (e1_advance),
    .e1_keep              (e1_keep),
    .e2_valid_reg         (e2_valid_reg),
    .edges_done           (edges_done),
    .read_due             (read_due),
    .ram_ce               (ram_ce),
    .ram_we               (ram_we),
    .ram_addr             (ram_addr),
    .win_corr_reg         (win_corr_reg),
    .e1_spatial           (e1_spatial),
    .e1_down              (e1_down),
    .e1_layer_reg         (e1_layer_reg),
    .array_a              (array_a),
    .array_b              (array_b),
    .win_layers_reg       (win_layers_reg),
    .win_distance_reg     (win_distance_reg),
    .win_commit_layers_reg(win_commit_layers_reg),
    .win_stream_reg       (win_stream_reg),
    .win_z                (win_z),
    .rec_fire             (rec_fire),
    .frame_x_flat         (frame_x_flat),
    .frame_z_flat         (frame_z_flat)
);
