// Commit unit and correction output under test

`include "kuf_defs.vh"

module kuf_commit_tb (
    input logic clk,
    input logic rst_n,

    input  logic                     desc_valid,
    output logic                     desc_ready,
    input  logic [`KUF_STREAM_W-1:0] desc_stream,
    input  logic [ `KUF_BASIS_W-1:0] desc_basis,
    input  logic                     desc_last_basis,
    input  logic [   `KUF_SEQ_W-1:0] desc_first_seq,
    input  logic [ `KUF_LAYER_W-1:0] desc_layers,
    input  logic [ `KUF_LAYER_W-1:0] desc_commit_layers,
    input  logic                     desc_final,
    input  logic                     desc_first_of_run,
    input  logic [  `KUF_DIST_W-1:0] desc_distance,
    input  logic                     desc_logical,
    input  logic                     desc_corr,

    input  logic                          edge_valid,
    output logic                          edge_ready,
    input  logic                          edge_end,
    input  logic [      `KUF_LAYER_W-1:0] edge_layer,
    input  logic [       `KUF_TILE_W-1:0] edge_tile,
    input  logic [$clog2(`KUF_PORTS)-1:0] edge_port,

    output logic                         wb_valid,
    input  logic                         wb_ready,
    output logic [    `KUF_STREAM_W-1:0] wb_stream,
    output logic [`KUF_ROUND_SLOT_W-1:0] wb_slot,
    output logic [     `KUF_BASIS_W-1:0] wb_basis,
    output logic                         wb_large,
    output logic                         wb_none,
    output logic [       `KUF_TILES-1:0] wb_toggle,

    input  logic                      mark_rd_valid,
    input  logic [  `KUF_LAYER_W-1:0] mark_rd_layer,
    input  logic                      mark_rd_last,
    output logic [`KUF_DATA_BITS-1:0] mark_rd_data,
    output logic                      marks_ready,
    output logic                      rec_valid,
    output logic                      rec_ready,

    input  logic [                      `KUF_STREAM_W-1:0] frame_rd_stream,
    input  logic                                           frame_rd_pauli,
    input  logic [`KUF_FSEL_WORD_MSB-`KUF_FSEL_WORD_LSB:0] frame_rd_word,
    output logic [                   `KUF_AXIL_DATA_W-1:0] frame_rd_data,
    output logic [                     2*`KUF_STREAMS-1:0] observables,
    output logic                                           busy,

    output logic [     `KUF_AXIS_W-1:0] m_axis_tdata,
    output logic                        m_axis_tvalid,
    input  logic                        m_axis_tready,
    output logic                        m_axis_tlast,
    output logic [   `KUF_STREAM_W-1:0] m_axis_tid,
    output logic [`KUF_OUT_TUSER_W-1:0] m_axis_tuser,

    output logic                     sent_valid,
    output logic [`KUF_STREAM_W-1:0] sent_stream,
    output logic [   `KUF_SEQ_W-1:0] sent_seq
);

  logic [ `KUF_STREAM_W-1:0] rec_stream;
  logic                      rec_basis;
  logic                      rec_last_basis;
  logic [    `KUF_SEQ_W-1:0] rec_seq;
  logic                      rec_logical;
  logic [   `KUF_DIST_W-1:0] rec_distance;
  logic [`KUF_DATA_BITS-1:0] rec_mask;
  logic                      rec_flip;
  logic                      rec_obs;

  kuf_commit u_commit (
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
      .mark_rd_valid     (mark_rd_valid),
      .mark_rd_layer     (mark_rd_layer),
      .mark_rd_last      (mark_rd_last),
      .mark_rd_data      (mark_rd_data),
      .marks_ready       (marks_ready),
      .frame_rd_stream   (frame_rd_stream),
      .frame_rd_pauli    (frame_rd_pauli),
      .frame_rd_word     (frame_rd_word),
      .frame_rd_data     (frame_rd_data),
      .observables       (observables),
      .busy              (busy)
  );

  kuf_output u_output (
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
