// Window manager checker

`include "kuf_defs.vh"

module kuf_wm_checker #(
    parameter MAX_DISTANCE = `KUF_MAX_DISTANCE,
    parameter MAX_WINDOW   = `KUF_MAX_WINDOW,
    parameter CMD_DEPTH    = 4,
    parameter PIPE_DEPTH   = `KUF_TILE_PIPE_DEPTH,
    parameter CPL_DEPTH    = 4
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            rnd_valid,
    input wire [       `KUF_STREAM_W-1:0] rnd_stream,
    input wire                            rnd_eor,
    input wire [        `KUF_EPOCH_W-1:0] rnd_epoch,
    input wire                            eor_mark_valid,
    input wire [       `KUF_STREAM_W-1:0] eor_mark_stream,
    input wire                            rel_valid,
    input wire [       `KUF_STREAM_W-1:0] rel_stream,
    input wire [        `KUF_LAYER_W-1:0] rel_count,
    input wire                            wb_done,
    input wire [       `KUF_STREAM_W-1:0] wb_done_stream,
    input wire [        `KUF_BASIS_W-1:0] wb_done_basis,
    input wire [         `KUF_EPOCHS-1:0] epoch_in_use,
    input wire                            sent_valid,
    input wire [       `KUF_STREAM_W-1:0] sent_stream,
    input wire [          `KUF_SEQ_W-1:0] sent_seq,
    input wire                            desc_valid,
    input wire                            desc_ready,
    input wire [       `KUF_STREAM_W-1:0] desc_stream,
    input wire [        `KUF_BASIS_W-1:0] desc_basis,
    input wire                            desc_last_basis,
    input wire [          `KUF_SEQ_W-1:0] desc_first_seq,
    input wire [        `KUF_LAYER_W-1:0] desc_layers,
    input wire [        `KUF_LAYER_W-1:0] desc_commit_layers,
    input wire                            desc_final,
    input wire                            desc_corr,
    input wire                            cmd_valid,
    input wire [          `KUF_CMD_W-1:0] cmd_code,
    input wire                            acc_valid,
    input wire [       `KUF_ACC_OP_W-1:0] acc_op,
    input wire                            peel_mode,
    input wire                            token_valid,
    input wire                            token_busy,
    input wire                            cpl_active,
    input wire                            phase_done,
    input wire                            peel_start,
    input wire                            peel_done,
    input wire                            cfg_basis,
    input wire [`KUF_CLASS_WEIGHTS_W-1:0] cfg_weights,
    input wire [        `KUF_LAYER_W-1:0] cfg_layers,
    input wire                            loader_valid,
    input wire                            loader_last,
    input wire                            peel_contact_valid,
    input wire [        `KUF_LAYER_W-1:0] peel_contact_layer,
    input wire [         `KUF_DIST_W-1:0] cfg_distance,
    input wire                            wait_wb_clear,
    input wire                            br_valid,
    input wire                            br_ready,
    input wire                            br_rdata_valid,
    input wire                            mark_rd_valid,
    input wire [        `KUF_LAYER_W-1:0] mark_rd_layer,
    input wire                            mark_rd_last,
    input wire [`KUF_SIZE_DATA_BITS(MAX_DISTANCE)-1:0] mark_rd_data,
    input wire                            marks_ready,
    input wire [`KUF_SIZE_DATA_BITS(MAX_DISTANCE)-1:0] loader_row_flags,
    input wire [`KUF_SIZE_DATA_BITS(MAX_DISTANCE)-1:0] loader_layer_marks,
    input wire [`KUF_SIZE_DATA_BITS(MAX_DISTANCE)-1:0] loader_mark_flags,
    input wire [`KUF_SIZE_BUF_ADDR_W(MAX_WINDOW)-1:0] br_addr,
    input wire                            cfg_final,
    input wire                            cfg_time_edges,
    input wire [        `KUF_LAYER_W-1:0] loader_layer,
    input wire [`KUF_SIZE_TILES(MAX_DISTANCE)-1:0] load_time_erasure,
    input wire [`KUF_SIZE_TILES(MAX_DISTANCE)-1:0] loader_time_hold,
    input wire                            window_erasure,
    input wire                            window_leak
);

  localparam STREAMS = `KUF_STREAMS;
  localparam SLOTS = `KUF_SIZE_ROUND_SLOTS(MAX_WINDOW);
  localparam SLOT_W = `KUF_SIZE_ROUND_SLOT_W(MAX_WINDOW);
  localparam HOLDOFF = CMD_DEPTH + PIPE_DEPTH + CPL_DEPTH;
  localparam QUIET_CYCLES = (CPL_DEPTH > 2) ? CPL_DEPTH : 2;
  localparam SEQ_W = `KUF_SEQ_W;
  localparam EPOCHS = `KUF_EPOCHS;
  // A stream's noticed and unsent rounds fit in half the ring (asserted below)
  localparam RING_W = SLOT_W + 2;
  localparam RING = 1 << RING_W;

  // Issued toggles and completion history
  int unsigned since_toggle;
  int unsigned since_command;
  int unsigned quiet_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_toggle  <= HOLDOFF;
      since_command <= HOLDOFF;
      quiet_cycles  <= 0;
    end else begin
      if (acc_valid && !peel_mode && acc_op == `KUF_ACC_TOGGLE_PAR) begin
        since_toggle <= 0;
      end else if (since_toggle < HOLDOFF) begin
        since_toggle <= since_toggle + 1;
      end
      if (cmd_valid) begin
        since_command <= 0;
      end else if (since_command < HOLDOFF) begin
        since_command <= since_command + 1;
      end
      quiet_cycles <= (cpl_active || token_valid || token_busy) ? 0 : quiet_cycles + 1;
    end
  end

  phase_end_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_done |-> !cpl_active && !token_valid && !token_busy &&
                     quiet_cycles >= QUIET_CYCLES - 1);

  phase_end_after_toggles :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_done |-> since_toggle >= HOLDOFF && since_command >= HOLDOFF);

  no_token_in_peel :
  assert property (@(posedge clk) disable iff (!rst_n) peel_mode |-> !token_busy);

  // Own copy of the stream state
  logic [SLOTS-1:0] eor_shadow[STREAMS];
  logic [`KUF_SEQ_W-1:0] noticed[STREAMS];
  logic [`KUF_SEQ_W-1:0] committed[STREAMS];
  logic [`KUF_SEQ_W-1:0] released[STREAMS];
  logic [`KUF_SEQ_W-1:0] last_first[STREAMS];
  logic [`KUF_LAYER_W-1:0] last_layers[STREAMS];
  logic [STREAMS-1:0] last_open;
  logic [2*STREAMS-1:0] outstanding;

  wire desc_fire = desc_valid && desc_ready;
  wire [2:0] desc_index = {desc_stream, desc_basis == `KUF_BASIS_Z};
  wire [2:0] done_index = {wb_done_stream, wb_done_basis == `KUF_BASIS_Z};

  logic window_cut_ok;
  logic window_new;
  logic window_repeat;

  always_comb begin
    window_cut_ok = 1'b1;
    for (int i = 0; i + 1 < desc_layers; i++) begin
      if (eor_shadow[desc_stream][SLOT_W'(desc_first_seq+i)]) begin
        window_cut_ok = 1'b0;
      end
    end
    if (desc_final) begin
      if (!eor_shadow[desc_stream][SLOT_W'(desc_first_seq + SEQ_W'(desc_layers) - 1)] ||
          desc_commit_layers != desc_layers) begin
        window_cut_ok = 1'b0;
      end
    end else if (desc_commit_layers >= desc_layers || desc_commit_layers == 0) begin
      window_cut_ok = 1'b0;
    end
    if (desc_first_seq + SEQ_W'(desc_layers) > noticed[desc_stream]) begin
      window_cut_ok = 1'b0;
    end
  end

  assign window_new = (desc_first_seq == committed[desc_stream]);
  assign window_repeat = last_open[desc_stream] && desc_basis == `KUF_BASIS_Z &&
                         desc_first_seq == last_first[desc_stream] &&
                         desc_layers == last_layers[desc_stream];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < STREAMS; s++) begin
        noticed[s]   <= '0;
        committed[s] <= '0;
        released[s]  <= '0;
      end
      last_open   <= '0;
      outstanding <= '0;
    end else begin
      if (rnd_valid) begin
        eor_shadow[rnd_stream][SLOT_W'(noticed[rnd_stream])] <= rnd_eor;
        noticed[rnd_stream] <= noticed[rnd_stream] + 1;
      end
      if (eor_mark_valid) begin
        if (rnd_valid && rnd_stream == eor_mark_stream) begin
          eor_shadow[eor_mark_stream][SLOT_W'(noticed[eor_mark_stream])] <= 1'b1;
        end else if (noticed[eor_mark_stream] != 0) begin
          eor_shadow[eor_mark_stream][SLOT_W'(noticed[eor_mark_stream]-1)] <= 1'b1;
        end
      end
      if (desc_fire) begin
        if (window_new) begin
          committed[desc_stream]   <= committed[desc_stream] + SEQ_W'(desc_commit_layers);
          last_first[desc_stream]  <= desc_first_seq;
          last_layers[desc_stream] <= desc_layers;
          last_open[desc_stream]   <= (desc_basis == `KUF_BASIS_X) && !desc_last_basis;
        end else begin
          last_open[desc_stream] <= 1'b0;
        end
      end
      if (wb_done) begin
        outstanding[done_index] <= 1'b0;
      end
      if (desc_fire) begin
        outstanding[desc_index] <= 1'b1;
      end
      if (rel_valid) begin
        released[rel_stream] <= released[rel_stream] + SEQ_W'(rel_count);
      end
    end
  end

  window_within_run :
  assert property (@(posedge clk) disable iff (!rst_n) desc_fire |-> window_cut_ok);

  window_committed_once :
  assert property (@(posedge clk) disable iff (!rst_n) desc_fire |-> window_new || window_repeat);

  release_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid |-> released[rel_stream] + SEQ_W'(rel_count) <= committed[rel_stream]);

  load_after_write_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_code == `KUF_CMD_LOAD |-> !outstanding[desc_index]);

  write_back_expected :
  assert property (@(posedge clk) disable iff (!rst_n) wb_done |-> outstanding[done_index]);

  // Last basis: Z alone or after X, and the Z window of both bases repeats the X window
  desc_z_last_basis :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && desc_basis == `KUF_BASIS_Z |-> desc_last_basis);

  desc_second_basis_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_fire && window_repeat |-> desc_last_basis && !window_new);

  desc_open_window_repeats :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_fire && last_open[desc_stream] |-> window_repeat);

  // Epoch use: our own count of noticed rounds per epoch, less the sent ones.
  // A round sent in cycle t leaves the count at the edge after t + 1, so the
  // count in cycle n is exactly what the window manager must show: notices up
  // to n - 1 and sent pulses up to n - 2.
  logic [`KUF_EPOCH_W-1:0] round_epoch[STREAMS][RING];
  logic [SEQ_W-1:0] sent_next[STREAMS];
  int unsigned carried[EPOCHS];
  logic sent_prev_valid;
  logic [`KUF_EPOCH_W-1:0] sent_prev_epoch;
  logic [EPOCHS-1:0] use_model;

  always_comb begin
    for (int e = 0; e < EPOCHS; e++) use_model[e] = carried[e] != 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < EPOCHS; e++) carried[e] <= 0;
      for (int s = 0; s < STREAMS; s++) sent_next[s] <= '0;
      sent_prev_valid <= 1'b0;
    end else begin
      for (int e = 0; e < EPOCHS; e++) begin
        carried[e] <= carried[e] + (rnd_valid && rnd_epoch == `KUF_EPOCH_W'(e)) -
                      (sent_prev_valid && sent_prev_epoch == `KUF_EPOCH_W'(e));
      end
      if (rnd_valid) round_epoch[rnd_stream][RING_W'(noticed[rnd_stream])] <= rnd_epoch;
      sent_prev_valid <= sent_valid;
      sent_prev_epoch <= round_epoch[sent_stream][RING_W'(sent_seq)];
      if (sent_valid) sent_next[sent_stream] <= sent_seq + 1;
    end
  end

  epoch_held_while_carried :
  assert property (@(posedge clk) disable iff (!rst_n) (use_model & ~epoch_in_use) == '0);

  epoch_released_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) (epoch_in_use & ~use_model) == '0);

  // No gap at the hand-over from ingest, which covers a round up to its notice
  logic notice_reg;
  logic [`KUF_EPOCH_W-1:0] notice_epoch_reg;

  always @(posedge clk) begin
    notice_reg <= rst_n && rnd_valid;
    notice_epoch_reg <= rnd_epoch;
  end

  epoch_notice_handover :
  assert property (@(posedge clk) disable iff (!rst_n)
      notice_reg |-> epoch_in_use[notice_epoch_reg]);

  sent_in_round_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_valid |-> sent_seq == sent_next[sent_stream]);

  sent_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_valid |-> SEQ_W'(committed[sent_stream] - sent_seq - 1) < {1'b1, {(SEQ_W - 1) {1'b0}}});

  // The window manager tells rounds apart by RING_W bits of their number
  logic unsent_bounded;

  always_comb begin
    unsent_bounded = 1'b1;
    for (int s = 0; s < STREAMS; s++) begin
      if (SEQ_W'(noticed[s] - sent_next[s]) >= 2 * SLOTS) unsent_bounded = 1'b0;
    end
  end

  unsent_rounds_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) unsent_bounded);

  c_epoch_freed :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(epoch_in_use[0]));

  // Handshakes
  desc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid && !desc_ready |=> desc_valid && $stable(
      desc_first_seq
  ) && $stable(
      desc_stream
  ) && $stable(
      desc_basis
  ));

  peel_once :
  assert property (@(posedge clk) disable iff (!rst_n) peel_start |-> peel_mode);

  peel_done_in_peel :
  assert property (@(posedge clk) disable iff (!rst_n) peel_done |-> peel_mode);

  // Contact beats share the load bus with the loader, so they must come only
  // in the sequencer's peel state, never with a loader beat, and only for
  // loaded layers
  contact_beat_alone :
  assert property (@(posedge clk) disable iff (!rst_n) peel_contact_valid |-> !loader_valid);

  contact_beat_in_peel :
  assert property (@(posedge clk) disable iff (!rst_n) peel_contact_valid |-> peel_mode);

  contact_beat_loaded_layer :
  assert property (@(posedge clk) disable iff (!rst_n)
      peel_contact_valid |-> peel_contact_layer < cfg_layers);

  c_contact_beat :
  cover property (@(posedge clk) disable iff (!rst_n) peel_contact_valid);

  // Basis and weights hold from LOAD to the end of the peel, match the
  // descriptor, and every weight the array gets is 1 to 7
  logic decode_open;
  logic weights_nonzero;

  always @(posedge clk) begin
    if (!rst_n) begin
      decode_open <= 1'b0;
    end else if (cmd_valid && cmd_code == `KUF_CMD_LOAD) begin
      decode_open <= 1'b1;
    end else if (peel_done) begin
      decode_open <= 1'b0;
    end
  end

  always_comb begin
    weights_nonzero = 1'b1;
    for (int c = 0; c < `KUF_CLASSES; c++) begin
      if (cfg_weights[c*`KUF_WEIGHT_W+:`KUF_WEIGHT_W] == '0) weights_nonzero = 1'b0;
    end
  end

  cfg_weights_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (decode_open || (cmd_valid && cmd_code == `KUF_CMD_LOAD)) && !peel_done |=> $stable(
      cfg_basis
  ) && $stable(
      cfg_weights
  ));

  cfg_basis_of_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid |-> cfg_basis == (desc_basis == `KUF_BASIS_Z));

  cfg_weights_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_code == `KUF_CMD_LOAD |-> weights_nonzero);

  // Correlated windows. desc_corr and cfg_basis hold for the whole window
  // basis, so together they mark the Z basis of a correlated window.
  localparam DATA_COLS = MAX_DISTANCE;
  localparam DATA_BITS = MAX_DISTANCE * MAX_DISTANCE;

  wire z_of_corr = desc_corr && cfg_basis;
  wire load_cmd = cmd_valid && cmd_code == `KUF_CMD_LOAD;

  logic load_open;
  logic [`KUF_LAYER_W:0] marks_read;
  logic [`KUF_LAYER_W:0] marks_expected;
  logic mark_answer;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_open   <= 1'b0;
      marks_read  <= '0;
      mark_answer <= 1'b0;
    end else begin
      if (load_cmd) begin
        load_open <= 1'b1;
      end else if (loader_last) begin
        load_open <= 1'b0;
      end
      if (mark_rd_valid) begin
        marks_read <= marks_expected + 1'b1;
      end else if (load_cmd) begin
        marks_read <= '0;
      end
      mark_answer <= mark_rd_valid;
    end
  end

  // The first read can come in the cycle the LOAD command leaves
  assign marks_expected = load_cmd ? '0 : marks_read;

  z_load_after_fold_report :
  assert property (@(posedge clk) disable iff (!rst_n) load_cmd && z_of_corr |-> $past(
      marks_ready
  ));

  load_when_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_wb_clear && (!z_of_corr || marks_ready) |=> load_cmd);

  mark_read_in_z_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_rd_valid |-> z_of_corr && (load_open || load_cmd));

  mark_read_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_rd_valid |-> {1'b0, mark_rd_layer} == marks_expected);

  mark_read_last_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_rd_valid |-> mark_rd_last == (mark_rd_layer == cfg_layers - 1'b1));

  mark_last_with_read :
  assert property (@(posedge clk) disable iff (!rst_n) mark_rd_last |-> mark_rd_valid);

  mark_read_every_layer :
  assert property (@(posedge clk) disable iff (!rst_n)
      loader_last && z_of_corr |-> marks_read == {1'b0, cfg_layers});

  mark_read_with_row :
  assert property (@(posedge clk) disable iff (!rst_n) mark_rd_valid |-> br_valid && br_ready);

  // The commit unit counts on this spacing for its record reads
  mark_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) mark_rd_valid |=> !mark_rd_valid);

  // Widened marks of the answered read: our own copy, from the physical order
  // of the window distance to the array data stride
  logic [DATA_BITS-1:0] widened;
  logic left_single;
  logic right_single;

  always_comb begin
    int d;
    d = int'(cfg_distance);
    widened = '0;
    left_single = 1'b0;
    right_single = 1'b0;
    for (int r = 0; r < MAX_DISTANCE; r++) begin
      for (int c = 0; c < MAX_DISTANCE; c++) begin
        if (r < d && c < d) widened[r*DATA_COLS+c] = mark_rd_data[r*d+c];
      end
    end
    for (int i = 1; i < MAX_DISTANCE; i++) begin
      if (i % 2 == 1 && i <= d - 2) begin
        if (mark_rd_data[(i-1)*d] || mark_rd_data[i*d]) begin
          widened[(i-1)*DATA_COLS] = 1'b1;
          widened[i*DATA_COLS] = 1'b1;
        end
        if (mark_rd_data[(i-1)*d] != mark_rd_data[i*d]) left_single = 1'b1;
      end
      if (i % 2 == 0 && i <= d - 1) begin
        if (mark_rd_data[(i-1)*d+d-1] || mark_rd_data[i*d+d-1]) begin
          widened[(i-1)*DATA_COLS+d-1] = 1'b1;
          widened[i*DATA_COLS+d-1] = 1'b1;
        end
        if (mark_rd_data[(i-1)*d+d-1] != mark_rd_data[i*d+d-1]) right_single = 1'b1;
      end
    end
  end

  marks_widened :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_answer |-> br_rdata_valid && loader_layer_marks == widened);

  marks_only_when_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      br_rdata_valid && !mark_answer |-> loader_mark_flags == '0);

  c_z_load_waits_for_fold :
  cover property (@(posedge clk) disable iff (!rst_n)
      wait_wb_clear && z_of_corr && !marks_ready);

  c_pair_widened_left :
  cover property (@(posedge clk) disable iff (!rst_n) mark_answer && left_single);

  c_pair_widened_right :
  cover property (@(posedge clk) disable iff (!rst_n) mark_answer && right_single);

  c_mark_on_erased_qubit :
  cover property (@(posedge clk) disable iff (!rst_n)
      mark_answer && (loader_row_flags & loader_mark_flags) != '0);

  // Leakage flags on the load path. The sequencer's own copies of the
  // window's settings hold from LOAD to the last beat.
  localparam TILES = `KUF_SIZE_TILES(MAX_DISTANCE);
  localparam LARGE_BUILD = (MAX_DISTANCE > `KUF_SMALL_DIST_MAX);
  localparam READS_W = 8;

  wire large_window = LARGE_BUILD && (cfg_distance > `KUF_SMALL_DIST_MAX);
  wire read_taken = br_valid && br_ready;
  wire newest_layer = (loader_layer == cfg_layers - 1'b1);
  wire [1:0] rows_per_layer = !large_window ? 2'd1 :
                              (2'd1 + {1'b0, window_erasure || window_leak} + {1'b0, window_leak});

  logic [READS_W-1:0] reads;
  logic [READS_W-1:0] reads_next;
  logic [1:0] layer_row;
  logic [1:0] layer_row_next;
  logic [1:0] row_expected;

  assign reads_next = (load_cmd ? '0 : reads) + READS_W'(read_taken);

  always_comb begin
    layer_row_next = load_cmd ? 2'd0 : layer_row;
    case (layer_row_next)
      2'd0: row_expected = cfg_basis ? `KUF_LARGE_ROW_Z : `KUF_LARGE_ROW_X;
      2'd1: row_expected = (window_erasure || window_leak) ? `KUF_LARGE_ROW_E0 : `KUF_LARGE_ROW_M;
      default: row_expected = `KUF_LARGE_ROW_M;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reads <= '0;
      layer_row <= 2'd0;
    end else begin
      reads <= reads_next;
      if (read_taken) begin
        layer_row <= (layer_row_next + 1'b1 == rows_per_layer) ? 2'd0 : layer_row_next + 1'b1;
      end else if (load_cmd) begin
        layer_row <= 2'd0;
      end
    end
  end

  time_erasure_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      loader_valid && (!window_leak || !cfg_time_edges || (cfg_final && newest_layer))
      |-> load_time_erasure == '0);

  time_erasure_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      !loader_valid |-> $stable(load_time_erasure));

  rows_of_layer :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_taken && large_window |-> br_addr[1:0] == row_expected);

  rows_of_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      loader_last |-> reads == {2'b00, cfg_layers} * {6'd0, rows_per_layer});

  c_time_erasure :
  cover property (@(posedge clk) disable iff (!rst_n) loader_valid && load_time_erasure != '0);

  c_time_erasure_open_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
      loader_valid && !cfg_final && newest_layer && load_time_erasure != '0);

  c_final_layer_flags_ignored :
  cover property (@(posedge clk) disable iff (!rst_n)
      loader_valid && cfg_final && newest_layer && window_leak && cfg_time_edges &&
      $past(loader_time_hold) != '0);

  c_codecap_flags_ignored :
  cover property (@(posedge clk) disable iff (!rst_n)
      loader_valid && window_leak && !cfg_time_edges && $past(loader_time_hold) != '0);

  c_measure_row_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_taken && large_window && br_addr[1:0] == `KUF_LARGE_ROW_M);

  generate
    if (TILES > `KUF_LARGE_MZ_SPLIT) begin : g_tail
      c_z_tail_flag :
      cover property (@(posedge clk) disable iff (!rst_n)
          loader_valid && cfg_basis && load_time_erasure[TILES-1:`KUF_LARGE_MZ_SPLIT] != '0);
    end
  endgenerate

endmodule

bind kuf_window_manager kuf_wm_checker #(
    .MAX_DISTANCE(MAX_DISTANCE),
    .MAX_WINDOW  (MAX_WINDOW),
    .CMD_DEPTH   (CMD_DEPTH),
    .PIPE_DEPTH  (PIPE_DEPTH),
    .CPL_DEPTH   (CPL_DEPTH)
) u_wm_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .rnd_valid         (rnd_valid),
    .rnd_stream        (rnd_stream),
    .rnd_eor           (rnd_eor),
    .rnd_epoch         (rnd_epoch),
    .eor_mark_valid    (eor_mark_valid),
    .eor_mark_stream   (eor_mark_stream),
    .rel_valid         (rel_valid),
    .rel_stream        (rel_stream),
    .rel_count         (rel_count),
    .wb_done           (wb_done),
    .wb_done_stream    (wb_done_stream),
    .wb_done_basis     (wb_done_basis),
    .epoch_in_use      (epoch_in_use),
    .sent_valid        (sent_valid),
    .sent_stream       (sent_stream),
    .sent_seq          (sent_seq),
    .desc_valid        (desc_valid),
    .desc_ready        (desc_ready),
    .desc_stream       (desc_stream),
    .desc_basis        (desc_basis),
    .desc_last_basis   (desc_last_basis),
    .desc_first_seq    (desc_first_seq),
    .desc_layers       (desc_layers),
    .desc_commit_layers(desc_commit_layers),
    .desc_final        (desc_final),
    .desc_corr         (desc_corr),
    .cmd_valid         (cmd_valid),
    .cmd_code          (cmd_code),
    .acc_valid         (acc_valid),
    .acc_op            (acc_op),
    .peel_mode         (peel_mode),
    .token_valid       (token_valid),
    .token_busy        (token_busy),
    .cpl_active        (cpl_active),
    .phase_done        (phase_done),
    .peel_start        (peel_start),
    .peel_done         (peel_done),
    .cfg_basis         (cfg_basis),
    .cfg_weights       (cfg_weights),
    .cfg_layers        (cfg_layers),
    .loader_valid      (loader_valid),
    .loader_last       (loader_last),
    .peel_contact_valid(peel_contact_valid),
    .peel_contact_layer(peel_contact_layer),
    .cfg_distance      (cfg_distance),
    .wait_wb_clear     (wait_wb_clear),
    .br_valid          (br_valid),
    .br_ready          (br_ready),
    .br_rdata_valid    (br_rdata_valid),
    .mark_rd_valid     (mark_rd_valid),
    .mark_rd_layer     (mark_rd_layer),
    .mark_rd_last      (mark_rd_last),
    .mark_rd_data      (mark_rd_data),
    .marks_ready       (marks_ready),
    .loader_row_flags  (u_loader.row_flags),
    .loader_layer_marks(u_loader.layer_marks),
    .loader_mark_flags (u_loader.mark_flags),
    .br_addr           (br_addr),
    .cfg_final         (cfg_final),
    .cfg_time_edges    (cfg_time_edges),
    .loader_layer      (loader_layer),
    .load_time_erasure (load_time_erasure),
    .loader_time_hold  (u_loader.time_hold_reg),
    .window_erasure    (u_sequencer.erasure_reg),
    .window_leak       (u_sequencer.leak_reg)
);
