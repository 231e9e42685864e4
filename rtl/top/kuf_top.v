// Keelung-UF decoder top level

`include "kuf_defs.vh"

module kuf_top #(
    parameter MAX_DISTANCE = `KUF_MAX_DISTANCE,
    parameter MAX_WINDOW   = `KUF_MAX_WINDOW,
    parameter LINK_SLICES  = 0
) (
    input wire clk,
    input wire rst_n,
    input wire scan_en,

    input  wire [    `KUF_AXIS_W-1:0] s_axis_tdata,
    input  wire                       s_axis_tvalid,
    output wire                       s_axis_tready,
    input  wire                       s_axis_tlast,
    input  wire [  `KUF_STREAM_W-1:0] s_axis_tid,
    input  wire [`KUF_IN_TUSER_W-1:0] s_axis_tuser,

    output wire [     `KUF_AXIS_W-1:0] m_axis_tdata,
    output wire                        m_axis_tvalid,
    input  wire                        m_axis_tready,
    output wire                        m_axis_tlast,
    output wire [   `KUF_STREAM_W-1:0] m_axis_tid,
    output wire [`KUF_OUT_TUSER_W-1:0] m_axis_tuser,

    input  wire [    `KUF_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                            s_axil_awvalid,
    output wire                            s_axil_awready,
    input  wire [    `KUF_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [(`KUF_AXIL_DATA_W/8)-1:0] s_axil_wstrb,
    input  wire                            s_axil_wvalid,
    output wire                            s_axil_wready,
    output wire [                     1:0] s_axil_bresp,
    output wire                            s_axil_bvalid,
    input  wire                            s_axil_bready,
    input  wire [    `KUF_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire                            s_axil_arvalid,
    output wire                            s_axil_arready,
    output wire [    `KUF_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                     1:0] s_axil_rresp,
    output wire                            s_axil_rvalid,
    input  wire                            s_axil_rready,

    output wire irq
);

  // Build sizes
  localparam ROWS = `KUF_SIZE_ROWS(MAX_DISTANCE);
  localparam SLOTS = `KUF_SIZE_SLOTS(MAX_DISTANCE);
  localparam TILES = `KUF_SIZE_TILES(MAX_DISTANCE);
  localparam LAYERS = `KUF_SIZE_LAYERS(MAX_WINDOW);
  localparam DATA_BITS = `KUF_SIZE_DATA_BITS(MAX_DISTANCE);
  localparam TREE_DEPTH = `KUF_SIZE_TREE_DEPTH(MAX_DISTANCE);
  localparam PIPE_DEPTH = `KUF_TILE_PIPE_DEPTH;
  localparam ACC_LATENCY = 2 * TREE_DEPTH + PIPE_DEPTH;
  localparam ROUND_SLOT_W = `KUF_SIZE_ROUND_SLOT_W(MAX_WINDOW);
  localparam BUF_ADDR_W = `KUF_SIZE_BUF_ADDR_W(MAX_WINDOW);

  // Format and epochs
  wire [                        `KUF_DIST_W-1:0] fmt_distance;
  wire                                           fmt_erasure;
  wire                                           fmt_leak;
  wire [                      `KUF_STREAM_W-1:0] fmt_streams;
  wire [                       `KUF_EPOCH_W-1:0] fmt_epoch;
  wire                                           pend_valid;
  wire                                           pend_format;
  wire [                        `KUF_DIST_W-1:0] pend_distance;
  wire                                           pend_erasure;
  wire                                           pend_leak;
  wire [                      `KUF_STREAM_W-1:0] pend_streams;
  wire                                           epoch_free;
  wire [                       `KUF_EPOCH_W-1:0] epoch_next;
  wire                                           epoch_open;
  wire                                           packet_start;
  wire [                       `KUF_EPOCH_W-1:0] epoch_sel;
  wire [                        `KUF_DIST_W-1:0] epoch_distance;
  wire [                       `KUF_LAYER_W-1:0] epoch_window;
  wire [                       `KUF_BASIS_W-1:0] epoch_basis;
  wire                                           epoch_codecap;
  wire                                           epoch_erasure;
  wire                                           epoch_leak;
  wire                                           epoch_logical;
  wire                                           epoch_corr;
  wire [                 `KUF_ALL_WEIGHTS_W-1:0] epoch_weights;
  wire [                        `KUF_EPOCHS-1:0] epoch_in_use;
  wire [                        `KUF_EPOCHS-1:0] ingest_epoch_use;
  wire [                        `KUF_EPOCHS-1:0] wm_epoch_use;

  // Buffer ports
  wire                                           br_valid;
  wire [                         BUF_ADDR_W-1:0] br_addr;
  wire                                           br_ready;
  wire                                           br_rdata_valid;
  wire [                    `KUF_BUF_DATA_W-1:0] br_rdata;

  // Round notices and release
  wire                                           rnd_valid;
  wire [                      `KUF_STREAM_W-1:0] rnd_stream;
  wire                                           rnd_eor;
  wire [                       `KUF_EPOCH_W-1:0] rnd_epoch;
  wire                                           eor_mark_valid;
  wire [                      `KUF_STREAM_W-1:0] eor_mark_stream;
  wire                                           rel_valid;
  wire [                      `KUF_STREAM_W-1:0] rel_stream;
  wire [                       `KUF_LAYER_W-1:0] rel_count;
  wire                                           drop_overflow;
  wire                                           drop_framing;
  wire                                           leak_round;

  // Write-back
  wire                                           wb_valid;
  wire                                           wb_ready;
  wire [                      `KUF_STREAM_W-1:0] wb_stream;
  wire [                       ROUND_SLOT_W-1:0] wb_slot;
  wire [                       `KUF_BASIS_W-1:0] wb_basis;
  wire                                           wb_large;
  wire                                           wb_none;
  wire [                              TILES-1:0] wb_toggle;
  wire                                           wb_done;
  wire [                      `KUF_STREAM_W-1:0] wb_done_stream;
  wire [                       `KUF_BASIS_W-1:0] wb_done_basis;

  // Timer, stagger and statistics
  wire [                       `KUF_LAYER_W-1:0] newest_window;
  wire [                   `KUF_AXIL_DATA_W-1:0] round_period;
  wire [          `KUF_STREAMS*`KUF_LAYER_W-1:0] stagger_k;
  wire                                           stat_window;
  wire [                   `KUF_AXIL_DATA_W-1:0] stat_decode_cycles;
  wire                                           stat_grow_step;
  wire                                           stat_cluster;

  // Array control
  wire [                        `KUF_DIST_W-1:0] cfg_distance;
  wire [                       `KUF_LAYER_W-1:0] cfg_layers;
  wire [                       `KUF_LAYER_W-1:0] cfg_commit_layers;
  wire                                           cfg_final;
  wire                                           cfg_time_edges;
  wire                                           cfg_basis;
  wire [               `KUF_CLASS_WEIGHTS_W-1:0] cfg_weights;
  wire                                           cmd_valid;
  wire [                         `KUF_CMD_W-1:0] cmd_code;
  wire                                           load_valid;
  wire [                       `KUF_LAYER_W-1:0] load_layer;
  wire [                              TILES-1:0] load_defect;
  wire [                          DATA_BITS-1:0] load_erasure;
  wire [                              TILES-1:0] load_time_erasure;
  wire                                           acc_valid;
  wire [                      `KUF_ACC_OP_W-1:0] acc_op;
  wire [                       `KUF_LAYER_W-1:0] acc_layer;
  wire [                        `KUF_TILE_W-1:0] acc_tile;
  wire                                           token_valid;
  wire [                          `KUF_ID_W-1:0] token_root;
  wire                                           token_ready;
  wire                                           cpl_active;
  wire                                           cpl_odd;

  // Array responses
  wire                                           acc_resp_valid;
  wire [                        `KUF_WORD_W-1:0] acc_resp_word;
  wire                                           acc_resp_down_full;
  wire [                         `KUF_PORTS-1:0] acc_resp_far_visited;
  wire [                         `KUF_PORTS-1:0] acc_resp_role_edge;
  wire [                         `KUF_PORTS-1:0] acc_resp_role_boundary;
  wire                                           min_mode;
  wire                                           min_valid;
  wire [                       `KUF_LAYER_W-1:0] min_layer;
  wire [                        `KUF_TILE_W-1:0] min_tile;

  // Peeling engine
  wire                                           peel_start;
  wire                                           peel_done;
  wire                                           peel_acc_valid;
  wire [                      `KUF_ACC_OP_W-1:0] peel_acc_op;
  wire [                       `KUF_LAYER_W-1:0] peel_acc_layer;
  wire [                        `KUF_TILE_W-1:0] peel_acc_tile;
  wire                                           peel_contact_valid;
  wire [                       `KUF_LAYER_W-1:0] peel_contact_layer;
  wire                                           edge_valid;
  wire                                           edge_ready;
  wire                                           edge_end;
  wire [                       `KUF_LAYER_W-1:0] edge_layer;
  wire [                        `KUF_TILE_W-1:0] edge_tile;
  wire [                 $clog2(`KUF_PORTS)-1:0] edge_port;

  // Descriptor
  wire                                           desc_valid;
  wire                                           desc_ready;
  wire [                      `KUF_STREAM_W-1:0] desc_stream;
  wire [                       `KUF_BASIS_W-1:0] desc_basis;
  wire                                           desc_last_basis;
  wire [                         `KUF_SEQ_W-1:0] desc_first_seq;
  wire [                       `KUF_LAYER_W-1:0] desc_layers;
  wire [                       `KUF_LAYER_W-1:0] desc_commit_layers;
  wire                                           desc_final;
  wire                                           desc_first_of_run;
  wire [                        `KUF_DIST_W-1:0] desc_distance;
  wire                                           desc_logical;
  wire                                           desc_corr;

  // Mark reads of correlated windows
  wire                                           mark_rd_valid;
  wire [                       `KUF_LAYER_W-1:0] mark_rd_layer;
  wire                                           mark_rd_last;
  wire [                          DATA_BITS-1:0] mark_rd_data;
  wire                                           marks_ready;

  // Records and frames
  wire                                           rec_valid;
  wire                                           rec_ready;
  wire [                      `KUF_STREAM_W-1:0] rec_stream;
  wire                                           rec_basis;
  wire                                           rec_last_basis;
  wire [                         `KUF_SEQ_W-1:0] rec_seq;
  wire                                           rec_logical;
  wire [                        `KUF_DIST_W-1:0] rec_distance;
  wire [                          DATA_BITS-1:0] rec_mask;
  wire                                           rec_flip;
  wire                                           rec_obs;
  wire [                      `KUF_STREAM_W-1:0] frame_rd_stream;
  wire                                           frame_rd_pauli;
  wire [`KUF_FSEL_WORD_MSB-`KUF_FSEL_WORD_LSB:0] frame_rd_word;
  wire [                   `KUF_AXIL_DATA_W-1:0] frame_rd_data;
  wire [                     2*`KUF_STREAMS-1:0] observables;
  wire                                           commit_busy;

  // Last records sent, which end the use of a round's epoch
  wire                                           sent_valid;
  wire [                      `KUF_STREAM_W-1:0] sent_stream;
  wire [                         `KUF_SEQ_W-1:0] sent_seq;

  // An epoch is in use from a round's first beat in ingest until its last
  // record is sent, and busy also covers the commit unit and the output
  wire                                           busy;

  assign epoch_in_use = ingest_epoch_use | wm_epoch_use;
  assign busy = (|epoch_in_use) || commit_busy || m_axis_tvalid;

  // Syndrome ingest and buffer
  kuf_ingest_path #(
      .MAX_DISTANCE(MAX_DISTANCE),
      .MAX_WINDOW  (MAX_WINDOW)
  ) u_ingest_path (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .s_axis_tlast    (s_axis_tlast),
      .s_axis_tid      (s_axis_tid),
      .s_axis_tuser    (s_axis_tuser),
      .fmt_distance    (fmt_distance),
      .fmt_erasure     (fmt_erasure),
      .fmt_leak        (fmt_leak),
      .fmt_streams     (fmt_streams),
      .fmt_epoch       (fmt_epoch),
      .pend_valid      (pend_valid),
      .pend_format     (pend_format),
      .pend_distance   (pend_distance),
      .pend_erasure    (pend_erasure),
      .pend_leak       (pend_leak),
      .pend_streams    (pend_streams),
      .epoch_free      (epoch_free),
      .epoch_next      (epoch_next),
      .epoch_open      (epoch_open),
      .packet_start    (packet_start),
      .ingest_epoch_use(ingest_epoch_use),
      .rnd_valid       (rnd_valid),
      .rnd_stream      (rnd_stream),
      .rnd_eor         (rnd_eor),
      .rnd_epoch       (rnd_epoch),
      .eor_mark_valid  (eor_mark_valid),
      .eor_mark_stream (eor_mark_stream),
      .rel_valid       (rel_valid),
      .rel_stream      (rel_stream),
      .rel_count       (rel_count),
      .drop_overflow   (drop_overflow),
      .drop_framing    (drop_framing),
      .leak_round      (leak_round),
      .br_valid        (br_valid),
      .br_addr         (br_addr),
      .br_ready        (br_ready),
      .br_rdata_valid  (br_rdata_valid),
      .br_rdata        (br_rdata),
      .wb_valid        (wb_valid),
      .wb_ready        (wb_ready),
      .wb_stream       (wb_stream),
      .wb_slot         (wb_slot),
      .wb_basis        (wb_basis),
      .wb_large        (wb_large),
      .wb_none         (wb_none),
      .wb_toggle       (wb_toggle),
      .wb_done         (wb_done),
      .wb_done_stream  (wb_done_stream),
      .wb_done_basis   (wb_done_basis)
  );

  // Control and status
  kuf_csr #(
      .MAX_DISTANCE(MAX_DISTANCE),
      .MAX_WINDOW  (MAX_WINDOW)
  ) u_csr (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (s_axil_awready),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (s_axil_wready),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (s_axil_bready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .irq               (irq),
      .busy              (busy),
      .fmt_distance      (fmt_distance),
      .fmt_erasure       (fmt_erasure),
      .fmt_leak          (fmt_leak),
      .fmt_streams       (fmt_streams),
      .fmt_epoch         (fmt_epoch),
      .pend_valid        (pend_valid),
      .pend_format       (pend_format),
      .pend_distance     (pend_distance),
      .pend_erasure      (pend_erasure),
      .pend_leak         (pend_leak),
      .pend_streams      (pend_streams),
      .epoch_free        (epoch_free),
      .epoch_next        (epoch_next),
      .epoch_open        (epoch_open),
      .packet_start      (packet_start),
      .epoch_sel         (epoch_sel),
      .epoch_distance    (epoch_distance),
      .epoch_window      (epoch_window),
      .epoch_basis       (epoch_basis),
      .epoch_codecap     (epoch_codecap),
      .epoch_erasure     (epoch_erasure),
      .epoch_leak        (epoch_leak),
      .epoch_logical     (epoch_logical),
      .epoch_corr        (epoch_corr),
      .epoch_weights     (epoch_weights),
      .epoch_in_use      (epoch_in_use),
      .round_period      (round_period),
      .newest_window     (newest_window),
      .stagger_k         (stagger_k),
      .stat_window       (stat_window),
      .stat_decode_cycles(stat_decode_cycles),
      .stat_grow_step    (stat_grow_step),
      .stat_cluster      (stat_cluster),
      .drop_overflow     (drop_overflow),
      .drop_framing      (drop_framing),
      .leak_round        (leak_round),
      .frame_rd_stream   (frame_rd_stream),
      .frame_rd_pauli    (frame_rd_pauli),
      .frame_rd_word     (frame_rd_word),
      .frame_rd_data     (frame_rd_data),
      .observables       (observables)
  );

  // Window manager
  kuf_window_manager #(
      .MAX_DISTANCE(MAX_DISTANCE),
      .MAX_WINDOW  (MAX_WINDOW),
      .CMD_DEPTH   (TREE_DEPTH),
      .PIPE_DEPTH  (PIPE_DEPTH),
      .CPL_DEPTH   (TREE_DEPTH)
  ) u_window_manager (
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
      .br_valid          (br_valid),
      .br_addr           (br_addr),
      .br_ready          (br_ready),
      .br_rdata_valid    (br_rdata_valid),
      .br_rdata          (br_rdata),
      .wb_done           (wb_done),
      .wb_done_stream    (wb_done_stream),
      .wb_done_basis     (wb_done_basis),
      .epoch_sel         (epoch_sel),
      .epoch_distance    (epoch_distance),
      .epoch_window      (epoch_window),
      .epoch_basis       (epoch_basis),
      .epoch_codecap     (epoch_codecap),
      .epoch_erasure     (epoch_erasure),
      .epoch_leak        (epoch_leak),
      .epoch_logical     (epoch_logical),
      .epoch_corr        (epoch_corr),
      .epoch_weights     (epoch_weights),
      .epoch_in_use      (wm_epoch_use),
      .sent_valid        (sent_valid),
      .sent_stream       (sent_stream),
      .sent_seq          (sent_seq),
      .round_period      (round_period),
      .newest_window     (newest_window),
      .stagger_k         (stagger_k),
      .peel_start        (peel_start),
      .peel_done         (peel_done),
      .peel_acc_valid    (peel_acc_valid),
      .peel_acc_op       (peel_acc_op),
      .peel_acc_layer    (peel_acc_layer),
      .peel_acc_tile     (peel_acc_tile),
      .peel_contact_valid(peel_contact_valid),
      .peel_contact_layer(peel_contact_layer),
      .desc_valid        (desc_valid),
      .desc_ready        (desc_ready),
      .desc_stream       (desc_stream),
      .desc_basis        (desc_basis),
      .desc_last_basis   (desc_last_basis),
      .desc_first_seq    (desc_first_seq),
      .desc_layers       (desc_layers),
      .desc_commit_layers(desc_commit_layers),
      .desc_final        (desc_final),
      .desc_first_of_run (desc_first_of_run),
      .desc_distance     (desc_distance),
      .desc_logical      (desc_logical),
      .desc_corr         (desc_corr),
      .mark_rd_valid     (mark_rd_valid),
      .mark_rd_layer     (mark_rd_layer),
      .mark_rd_last      (mark_rd_last),
      .mark_rd_data      (mark_rd_data),
      .marks_ready       (marks_ready),
      .stat_window       (stat_window),
      .stat_decode_cycles(stat_decode_cycles),
      .stat_grow_step    (stat_grow_step),
      .cfg_distance      (cfg_distance),
      .cfg_layers        (cfg_layers),
      .cfg_commit_layers (cfg_commit_layers),
      .cfg_final         (cfg_final),
      .cfg_time_edges    (cfg_time_edges),
      .cfg_basis         (cfg_basis),
      .cfg_weights       (cfg_weights),
      .cmd_valid         (cmd_valid),
      .cmd_code          (cmd_code),
      .load_valid        (load_valid),
      .load_layer        (load_layer),
      .load_defect       (load_defect),
      .load_erasure      (load_erasure),
      .load_time_erasure (load_time_erasure),
      .acc_valid         (acc_valid),
      .acc_op            (acc_op),
      .acc_layer         (acc_layer),
      .acc_tile          (acc_tile),
      .token_valid       (token_valid),
      .token_root        (token_root),
      .token_ready       (token_ready),
      .cpl_active        (cpl_active),
      .cpl_odd           (cpl_odd)
  );

  // Tile array
  kuf_tile_array #(
      .ROWS       (ROWS),
      .SLOTS      (SLOTS),
      .LAYERS     (LAYERS),
      .LINK_SLICES(LINK_SLICES)
  ) u_array (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .scan_en               (scan_en),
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

  // Peeling engine: the window's layer counts are held on the array config
  kuf_peel #(
      .MAX_DISTANCE(MAX_DISTANCE),
      .MAX_WINDOW  (MAX_WINDOW),
      .ACC_LATENCY (ACC_LATENCY),
      .MIN_DEPTH   (TREE_DEPTH)
  ) u_peel (
      .clk                (clk),
      .rst_n              (rst_n),
      .start              (peel_start),
      .start_layers       (cfg_layers),
      .start_commit_layers(cfg_commit_layers),
      .done               (peel_done),
      .acc_valid          (peel_acc_valid),
      .acc_op             (peel_acc_op),
      .acc_layer          (peel_acc_layer),
      .acc_tile           (peel_acc_tile),
      .contact_valid      (peel_contact_valid),
      .contact_layer      (peel_contact_layer),
      .resp_valid         (acc_resp_valid),
      .resp_word          (acc_resp_word),
      .resp_down_full     (acc_resp_down_full),
      .resp_far_visited   (acc_resp_far_visited),
      .resp_role_edge     (acc_resp_role_edge),
      .resp_role_boundary (acc_resp_role_boundary),
      .min_mode           (min_mode),
      .min_valid          (min_valid),
      .min_layer          (min_layer),
      .min_tile           (min_tile),
      .edge_valid         (edge_valid),
      .edge_ready         (edge_ready),
      .edge_end           (edge_end),
      .edge_layer         (edge_layer),
      .edge_tile          (edge_tile),
      .edge_port          (edge_port),
      .cluster            (stat_cluster)
  );

  // Commit unit
  kuf_commit #(
      .MAX_DISTANCE(MAX_DISTANCE),
      .MAX_WINDOW  (MAX_WINDOW)
  ) u_commit (
      .clk               (clk),
      .rst_n             (rst_n),
      .desc_valid        (desc_valid),
      .desc_ready        (desc_ready),
      .desc_stream       (desc_stream),
      .desc_basis        (desc_basis),
      .desc_last_basis   (desc_last_basis),
      .desc_first_seq    (desc_first_seq),
      .desc_layers       (desc_layers),
      .desc_commit_layers(desc_commit_layers),
      .desc_final        (desc_final),
      .desc_first_of_run (desc_first_of_run),
      .desc_distance     (desc_distance),
      .desc_logical      (desc_logical),
      .desc_corr         (desc_corr),
      .edge_valid        (edge_valid),
      .edge_ready        (edge_ready),
      .edge_end          (edge_end),
      .edge_layer        (edge_layer),
      .edge_tile         (edge_tile),
      .edge_port         (edge_port),
      .wb_valid          (wb_valid),
      .wb_ready          (wb_ready),
      .wb_stream         (wb_stream),
      .wb_slot           (wb_slot),
      .wb_basis          (wb_basis),
      .wb_large          (wb_large),
      .wb_none           (wb_none),
      .wb_toggle         (wb_toggle),
      .rec_valid         (rec_valid),
      .rec_ready         (rec_ready),
      .rec_stream        (rec_stream),
      .rec_basis         (rec_basis),
      .rec_last_basis    (rec_last_basis),
      .rec_seq           (rec_seq),
      .rec_logical       (rec_logical),
      .rec_distance      (rec_distance),
      .rec_mask          (rec_mask),
      .rec_flip          (rec_flip),
      .rec_obs           (rec_obs),
      .frame_rd_stream   (frame_rd_stream),
      .frame_rd_pauli    (frame_rd_pauli),
      .frame_rd_word     (frame_rd_word),
      .frame_rd_data     (frame_rd_data),
      .observables       (observables),
      .mark_rd_valid     (mark_rd_valid),
      .mark_rd_layer     (mark_rd_layer),
      .mark_rd_last      (mark_rd_last),
      .mark_rd_data      (mark_rd_data),
      .marks_ready       (marks_ready),
      .busy              (commit_busy)
  );

  // Correction output
  kuf_output #(
      .MAX_DISTANCE(MAX_DISTANCE)
  ) u_output (
      .clk           (clk),
      .rst_n         (rst_n),
      .rec_valid     (rec_valid),
      .rec_ready     (rec_ready),
      .rec_stream    (rec_stream),
      .rec_basis     (rec_basis),
      .rec_last_basis(rec_last_basis),
      .rec_seq       (rec_seq),
      .rec_logical   (rec_logical),
      .rec_distance  (rec_distance),
      .rec_mask      (rec_mask),
      .rec_flip      (rec_flip),
      .rec_obs       (rec_obs),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tid    (m_axis_tid),
      .m_axis_tuser  (m_axis_tuser),
      .sent_valid    (sent_valid),
      .sent_stream   (sent_stream),
      .sent_seq      (sent_seq)
  );

endmodule
