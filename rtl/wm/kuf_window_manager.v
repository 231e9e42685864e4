// Window manager
//
// The stream unit keeps each stream's commit pointer and buffered rounds and
// picks ready windows round robin. The sequencer runs one window basis at a
// time on the array, the loader streams its rounds out of the syndrome buffer,
// and parity tokens come back as TOGGLE_PAR accesses. During PEEL the access
// bus is handed to the peeling engine without a register, so the engine sees
// the array's own access latency, and the engine's contact beats go out on the
// idle load bus.

`include "kuf_defs.vh"

module kuf_window_manager #(
    parameter MAX_DISTANCE = `KUF_MAX_DISTANCE,
    parameter MAX_WINDOW   = `KUF_MAX_WINDOW,
    parameter CMD_DEPTH    = `KUF_SIZE_TREE_DEPTH(`KUF_MAX_DISTANCE),
    parameter PIPE_DEPTH   = `KUF_TILE_PIPE_DEPTH,
    parameter CPL_DEPTH    = `KUF_SIZE_TREE_DEPTH(`KUF_MAX_DISTANCE)
) (
    input wire clk,
    input wire rst_n,

    // Round notices and end marks
    input wire                     rnd_valid,
    input wire [`KUF_STREAM_W-1:0] rnd_stream,
    input wire                     rnd_eor,
    input wire [ `KUF_EPOCH_W-1:0] rnd_epoch,
    input wire                     eor_mark_valid,
    input wire [`KUF_STREAM_W-1:0] eor_mark_stream,

    // Release
    output wire                     rel_valid,
    output wire [`KUF_STREAM_W-1:0] rel_stream,
    output wire [ `KUF_LAYER_W-1:0] rel_count,

    // Buffer read
    output wire                                        br_valid,
    output wire [`KUF_SIZE_BUF_ADDR_W(MAX_WINDOW)-1:0] br_addr,
    input  wire                                        br_ready,
    input  wire                                        br_rdata_valid,
    input  wire [                 `KUF_BUF_DATA_W-1:0] br_rdata,

    // Write-back done
    input wire                     wb_done,
    input wire [`KUF_STREAM_W-1:0] wb_done_stream,
    input wire [ `KUF_BASIS_W-1:0] wb_done_basis,

    // Epoch table
    output wire [      `KUF_EPOCH_W-1:0] epoch_sel,
    input  wire [       `KUF_DIST_W-1:0] epoch_distance,
    input  wire [      `KUF_LAYER_W-1:0] epoch_window,
    input  wire [      `KUF_BASIS_W-1:0] epoch_basis,
    input  wire                          epoch_codecap,
    input  wire                          epoch_erasure,
    input  wire                          epoch_leak,
    input  wire                          epoch_logical,
    input  wire                          epoch_corr,
    input  wire [`KUF_ALL_WEIGHTS_W-1:0] epoch_weights,
    output wire [       `KUF_EPOCHS-1:0] epoch_in_use,

    // Sent rounds
    input wire                     sent_valid,
    input wire [`KUF_STREAM_W-1:0] sent_stream,
    input wire [   `KUF_SEQ_W-1:0] sent_seq,

    // Round timer and stagger
    input  wire [         `KUF_AXIL_DATA_W-1:0] round_period,
    input  wire [             `KUF_LAYER_W-1:0] newest_window,
    output wire [`KUF_STREAMS*`KUF_LAYER_W-1:0] stagger_k,

    // Peeling engine
    output wire                     peel_start,
    input  wire                     peel_done,
    input  wire                     peel_acc_valid,
    input  wire [`KUF_ACC_OP_W-1:0] peel_acc_op,
    input  wire [ `KUF_LAYER_W-1:0] peel_acc_layer,
    input  wire [  `KUF_TILE_W-1:0] peel_acc_tile,
    input  wire                     peel_contact_valid,
    input  wire [ `KUF_LAYER_W-1:0] peel_contact_layer,

    // Descriptor
    output wire                     desc_valid,
    input  wire                     desc_ready,
    output wire [`KUF_STREAM_W-1:0] desc_stream,
    output wire [ `KUF_BASIS_W-1:0] desc_basis,
    output wire                     desc_last_basis,
    output wire [   `KUF_SEQ_W-1:0] desc_first_seq,
    output wire [ `KUF_LAYER_W-1:0] desc_layers,
    output wire [ `KUF_LAYER_W-1:0] desc_commit_layers,
    output wire                     desc_final,
    output wire                     desc_first_of_run,
    output wire [  `KUF_DIST_W-1:0] desc_distance,
    output wire                     desc_logical,
    output wire                     desc_corr,

    // Marks of the X window and the fold report
    output wire                                         mark_rd_valid,
    output wire [                     `KUF_LAYER_W-1:0] mark_rd_layer,
    output wire                                         mark_rd_last,
    input  wire [`KUF_SIZE_DATA_BITS(MAX_DISTANCE)-1:0] mark_rd_data,
    input  wire                                         marks_ready,

    // Statistics
    output wire                        stat_window,
    output wire [`KUF_AXIL_DATA_W-1:0] stat_decode_cycles,
    output wire                        stat_grow_step,

    // Tile array
    output wire [                      `KUF_DIST_W-1:0] cfg_distance,
    output wire [                     `KUF_LAYER_W-1:0] cfg_layers,
    output wire [                     `KUF_LAYER_W-1:0] cfg_commit_layers,
    output wire                                         cfg_final,
    output wire                                         cfg_time_edges,
    output wire                                         cfg_basis,
    output wire [             `KUF_CLASS_WEIGHTS_W-1:0] cfg_weights,
    output wire                                         cmd_valid,
    output wire [                       `KUF_CMD_W-1:0] cmd_code,
    output wire                                         load_valid,
    output wire [                     `KUF_LAYER_W-1:0] load_layer,
    output wire [    `KUF_SIZE_TILES(MAX_DISTANCE)-1:0] load_defect,
    output wire [`KUF_SIZE_DATA_BITS(MAX_DISTANCE)-1:0] load_erasure,
    output wire [    `KUF_SIZE_TILES(MAX_DISTANCE)-1:0] load_time_erasure,
    output wire                                         acc_valid,
    output wire [                    `KUF_ACC_OP_W-1:0] acc_op,
    output wire [                     `KUF_LAYER_W-1:0] acc_layer,
    output wire [                      `KUF_TILE_W-1:0] acc_tile,
    input  wire                                         token_valid,
    input  wire [                        `KUF_ID_W-1:0] token_root,
    output wire                                         token_ready,
    input  wire                                         cpl_active,
    input  wire                                         cpl_odd
);

  // Stream unit to sequencer
  wire                                          job_valid;
  wire                                          job_ready;
  wire [                     `KUF_STREAM_W-1:0] job_stream;
  wire [                        `KUF_SEQ_W-1:0] job_first_seq;
  wire [                      `KUF_LAYER_W-1:0] job_layers;
  wire [                      `KUF_LAYER_W-1:0] job_commit_layers;
  wire                                          job_final;
  wire                                          job_first_of_run;
  wire [                       `KUF_DIST_W-1:0] job_distance;
  wire [                      `KUF_BASIS_W-1:0] job_basis;
  wire                                          job_codecap;
  wire                                          job_erasure;
  wire                                          job_leak;
  wire                                          job_logical;
  wire                                          job_corr;
  wire [                `KUF_ALL_WEIGHTS_W-1:0] job_weights;
  wire                                          job_done;
  wire [                     `KUF_STREAM_W-1:0] job_done_stream;
  wire [                    2*`KUF_STREAMS-1:0] wb_pending;
  wire                                          issue_valid;
  wire [                     `KUF_STREAM_W-1:0] issue_stream;
  wire [                      `KUF_BASIS_W-1:0] issue_basis;
  wire [                      `KUF_LAYER_W-1:0] issue_commit_layers;
  wire                                          issue_last;

  // Loader control
  wire                                          loader_start;
  wire [                     `KUF_STREAM_W-1:0] loader_stream;
  wire [`KUF_SIZE_ROUND_SLOT_W(MAX_WINDOW)-1:0] loader_first_slot;
  wire [                      `KUF_BASIS_W-1:0] loader_basis;
  wire                                          loader_erasure;
  wire                                          loader_leak;
  wire                                          loader_codecap;
  wire                                          loader_final;
  wire                                          loader_marks;
  wire                                          loader_last;
  wire                                          loader_valid;
  wire [                      `KUF_LAYER_W-1:0] loader_layer;

  // Tokens and access bus
  wire                                          peel_mode;
  wire                                          toggle_valid;
  wire [                      `KUF_LAYER_W-1:0] toggle_layer;
  wire [                       `KUF_TILE_W-1:0] toggle_tile;
  wire                                          token_busy;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                          phase_done;
  wire                                          wait_wb_clear;
  /* verilator lint_on UNUSEDSIGNAL */

  kuf_wm_streams #(
      .MAX_WINDOW(MAX_WINDOW)
  ) u_streams (
      .clk                (clk),
      .rst_n              (rst_n),
      .rnd_valid          (rnd_valid),
      .rnd_stream         (rnd_stream),
      .rnd_eor            (rnd_eor),
      .rnd_epoch          (rnd_epoch),
      .eor_mark_valid     (eor_mark_valid),
      .eor_mark_stream    (eor_mark_stream),
      .epoch_sel          (epoch_sel),
      .epoch_distance     (epoch_distance),
      .epoch_window       (epoch_window),
      .epoch_basis        (epoch_basis),
      .epoch_codecap      (epoch_codecap),
      .epoch_erasure      (epoch_erasure),
      .epoch_leak         (epoch_leak),
      .epoch_logical      (epoch_logical),
      .epoch_corr         (epoch_corr),
      .epoch_weights      (epoch_weights),
      .epoch_in_use       (epoch_in_use),
      .sent_valid         (sent_valid),
      .sent_stream        (sent_stream),
      .sent_seq           (sent_seq),
      .round_period       (round_period),
      .newest_window      (newest_window),
      .stagger_k          (stagger_k),
      .wb_done            (wb_done),
      .wb_done_stream     (wb_done_stream),
      .wb_done_basis      (wb_done_basis),
      .rel_valid          (rel_valid),
      .rel_stream         (rel_stream),
      .rel_count          (rel_count),
      .issue_valid        (issue_valid),
      .issue_stream       (issue_stream),
      .issue_basis        (issue_basis),
      .issue_commit_layers(issue_commit_layers),
      .issue_last         (issue_last),
      .wb_pending         (wb_pending),
      .job_valid          (job_valid),
      .job_ready          (job_ready),
      .job_stream         (job_stream),
      .job_first_seq      (job_first_seq),
      .job_layers         (job_layers),
      .job_commit_layers  (job_commit_layers),
      .job_final          (job_final),
      .job_first_of_run   (job_first_of_run),
      .job_distance       (job_distance),
      .job_basis          (job_basis),
      .job_codecap        (job_codecap),
      .job_erasure        (job_erasure),
      .job_leak           (job_leak),
      .job_logical        (job_logical),
      .job_corr           (job_corr),
      .job_weights        (job_weights),
      .job_done           (job_done),
      .job_done_stream    (job_done_stream)
  );

  kuf_wm_sequencer #(
      .MAX_DISTANCE(MAX_DISTANCE),
      .MAX_WINDOW(MAX_WINDOW),
      .CMD_DEPTH(CMD_DEPTH),
      .PIPE_DEPTH(PIPE_DEPTH),
      .CPL_DEPTH(CPL_DEPTH)
  ) u_sequencer (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_valid          (job_valid),
      .job_ready          (job_ready),
      .job_stream         (job_stream),
      .job_first_seq      (job_first_seq),
      .job_layers         (job_layers),
      .job_commit_layers  (job_commit_layers),
      .job_final          (job_final),
      .job_first_of_run   (job_first_of_run),
      .job_distance       (job_distance),
      .job_basis          (job_basis),
      .job_codecap        (job_codecap),
      .job_erasure        (job_erasure),
      .job_leak           (job_leak),
      .job_logical        (job_logical),
      .job_corr           (job_corr),
      .job_weights        (job_weights),
      .job_done           (job_done),
      .job_done_stream    (job_done_stream),
      .wb_pending         (wb_pending),
      .issue_valid        (issue_valid),
      .issue_stream       (issue_stream),
      .issue_basis        (issue_basis),
      .issue_commit_layers(issue_commit_layers),
      .issue_last         (issue_last),
      .loader_start       (loader_start),
      .loader_stream      (loader_stream),
      .loader_first_slot  (loader_first_slot),
      .loader_basis       (loader_basis),
      .loader_erasure     (loader_erasure),
      .loader_leak        (loader_leak),
      .loader_codecap     (loader_codecap),
      .loader_final       (loader_final),
      .loader_marks       (loader_marks),
      .loader_last        (loader_last),
      .marks_ready        (marks_ready),
      .cfg_distance       (cfg_distance),
      .cfg_layers         (cfg_layers),
      .cfg_commit_layers  (cfg_commit_layers),
      .cfg_final          (cfg_final),
      .cfg_time_edges     (cfg_time_edges),
      .cfg_basis          (cfg_basis),
      .cfg_weights        (cfg_weights),
      .cmd_valid          (cmd_valid),
      .cmd_code           (cmd_code),
      .cpl_active         (cpl_active),
      .cpl_odd            (cpl_odd),
      .token_valid        (token_valid),
      .token_busy         (token_busy),
      .toggle_valid       (toggle_valid),
      .peel_mode          (peel_mode),
      .peel_start         (peel_start),
      .peel_done          (peel_done),
      .desc_valid         (desc_valid),
      .desc_ready         (desc_ready),
      .desc_stream        (desc_stream),
      .desc_basis         (desc_basis),
      .desc_last_basis    (desc_last_basis),
      .desc_first_seq     (desc_first_seq),
      .desc_layers        (desc_layers),
      .desc_commit_layers (desc_commit_layers),
      .desc_final         (desc_final),
      .desc_first_of_run  (desc_first_of_run),
      .desc_distance      (desc_distance),
      .desc_logical       (desc_logical),
      .desc_corr          (desc_corr),
      .stat_window        (stat_window),
      .stat_decode_cycles (stat_decode_cycles),
      .stat_grow_step     (stat_grow_step),
      .phase_done         (phase_done),
      .wait_wb_clear      (wait_wb_clear)
  );

  kuf_wm_loader #(
      .MAX_DISTANCE(MAX_DISTANCE),
      .MAX_WINDOW  (MAX_WINDOW)
  ) u_loader (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (loader_start),
      .stream           (loader_stream),
      .first_slot       (loader_first_slot),
      .layers           (cfg_layers),
      .distance         (cfg_distance),
      .basis            (loader_basis),
      .erasure          (loader_erasure),
      .leak             (loader_leak),
      .codecap          (loader_codecap),
      .final_window     (loader_final),
      .marks            (loader_marks),
      .br_valid         (br_valid),
      .br_addr          (br_addr),
      .br_ready         (br_ready),
      .br_rdata_valid   (br_rdata_valid),
      .br_rdata         (br_rdata),
      .mark_rd_valid    (mark_rd_valid),
      .mark_rd_layer    (mark_rd_layer),
      .mark_rd_last     (mark_rd_last),
      .mark_rd_data     (mark_rd_data),
      .load_valid       (loader_valid),
      .load_layer       (loader_layer),
      .load_defect      (load_defect),
      .load_erasure     (load_erasure),
      .load_time_erasure(load_time_erasure),
      .load_last        (loader_last)
  );

  kuf_wm_tokens #(
      .TILES(`KUF_SIZE_TILES(MAX_DISTANCE))
  ) u_tokens (
      .clk         (clk),
      .rst_n       (rst_n),
      .peel_mode   (peel_mode),
      .token_valid (token_valid),
      .token_root  (token_root),
      .token_ready (token_ready),
      .toggle_valid(toggle_valid),
      .toggle_layer(toggle_layer),
      .toggle_tile (toggle_tile),
      .busy        (token_busy)
  );

  // Access bus
  assign acc_valid = peel_mode ? peel_acc_valid : toggle_valid;
  assign acc_op = peel_mode ? peel_acc_op : `KUF_ACC_TOGGLE_PAR;
  assign acc_layer = peel_mode ? peel_acc_layer : toggle_layer;
  assign acc_tile = peel_mode ? peel_acc_tile : toggle_tile;

  // Load bus. Contact beats come only in PEEL, when the loader is idle. The
  // tiles ignore the defect and erasure fields of a contact beat, time
  // erasure included, so those keep the loader's last beat.
  assign load_valid = loader_valid || peel_contact_valid;
  assign load_layer = peel_contact_valid ? peel_contact_layer : loader_layer;

endmodule
