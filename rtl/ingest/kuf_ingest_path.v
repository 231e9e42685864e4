// Ingest and syndrome buffer joined by the row write port

`include "kuf_defs.vh"

module kuf_ingest_path #(
    parameter MAX_DISTANCE = `KUF_MAX_DISTANCE,
    parameter MAX_WINDOW   = `KUF_MAX_WINDOW
) (
    input wire clk,
    input wire rst_n,

    input  wire [    `KUF_AXIS_W-1:0] s_axis_tdata,
    input  wire                       s_axis_tvalid,
    output wire                       s_axis_tready,
    input  wire                       s_axis_tlast,
    input  wire [  `KUF_STREAM_W-1:0] s_axis_tid,
    input  wire [`KUF_IN_TUSER_W-1:0] s_axis_tuser,

    input  wire [  `KUF_DIST_W-1:0] fmt_distance,
    input  wire                     fmt_erasure,
    input  wire                     fmt_leak,
    input  wire [`KUF_STREAM_W-1:0] fmt_streams,
    input  wire [ `KUF_EPOCH_W-1:0] fmt_epoch,
    input  wire                     pend_valid,
    input  wire                     pend_format,
    input  wire [  `KUF_DIST_W-1:0] pend_distance,
    input  wire                     pend_erasure,
    input  wire                     pend_leak,
    input  wire [`KUF_STREAM_W-1:0] pend_streams,
    input  wire                     epoch_free,
    input  wire [ `KUF_EPOCH_W-1:0] epoch_next,
    output wire                     epoch_open,
    output wire                     packet_start,
    output wire [  `KUF_EPOCHS-1:0] ingest_epoch_use,

    output wire                     rnd_valid,
    output wire [`KUF_STREAM_W-1:0] rnd_stream,
    output wire                     rnd_eor,
    output wire [ `KUF_EPOCH_W-1:0] rnd_epoch,
    output wire                     leak_round,
    output wire                     eor_mark_valid,
    output wire [`KUF_STREAM_W-1:0] eor_mark_stream,
    input  wire                     rel_valid,
    input  wire [`KUF_STREAM_W-1:0] rel_stream,
    input  wire [ `KUF_LAYER_W-1:0] rel_count,
    output wire                     drop_overflow,
    output wire                     drop_framing,

    input  wire                                        br_valid,
    input  wire [`KUF_SIZE_BUF_ADDR_W(MAX_WINDOW)-1:0] br_addr,
    output wire                                        br_ready,
    output wire                                        br_rdata_valid,
    output wire [                 `KUF_BUF_DATA_W-1:0] br_rdata,

    input  wire                                          wb_valid,
    output wire                                          wb_ready,
    input  wire [                     `KUF_STREAM_W-1:0] wb_stream,
    input  wire [`KUF_SIZE_ROUND_SLOT_W(MAX_WINDOW)-1:0] wb_slot,
    input  wire [                      `KUF_BASIS_W-1:0] wb_basis,
    input  wire                                          wb_large,
    input  wire                                          wb_none,
    input  wire [     `KUF_SIZE_TILES(MAX_DISTANCE)-1:0] wb_toggle,
    output wire                                          wb_done,
    output wire [                     `KUF_STREAM_W-1:0] wb_done_stream,
    output wire [                      `KUF_BASIS_W-1:0] wb_done_basis
);

  wire                                        bw_valid;
  wire [`KUF_SIZE_BUF_ADDR_W(MAX_WINDOW)-1:0] bw_addr;
  wire [                 `KUF_BUF_DATA_W-1:0] bw_data;
  wire                                        bw_ready;

  kuf_ingest #(
      .MAX_DISTANCE(MAX_DISTANCE),
      .MAX_WINDOW  (MAX_WINDOW)
  ) u_ingest (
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
      .bw_valid        (bw_valid),
      .bw_addr         (bw_addr),
      .bw_data         (bw_data),
      .bw_ready        (bw_ready),
      .rnd_valid       (rnd_valid),
      .rnd_stream      (rnd_stream),
      .rnd_eor         (rnd_eor),
      .rnd_epoch       (rnd_epoch),
      .leak_round      (leak_round),
      .eor_mark_valid  (eor_mark_valid),
      .eor_mark_stream (eor_mark_stream),
      .rel_valid       (rel_valid),
      .rel_stream      (rel_stream),
      .rel_count       (rel_count),
      .drop_overflow   (drop_overflow),
      .drop_framing    (drop_framing)
  );

  kuf_syndrome_buffer #(
      .MAX_DISTANCE(MAX_DISTANCE),
      .MAX_WINDOW  (MAX_WINDOW)
  ) u_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .bw_valid      (bw_valid),
      .bw_addr       (bw_addr),
      .bw_data       (bw_data),
      .bw_ready      (bw_ready),
      .br_valid      (br_valid),
      .br_addr       (br_addr),
      .br_ready      (br_ready),
      .br_rdata_valid(br_rdata_valid),
      .br_rdata      (br_rdata),
      .wb_valid      (wb_valid),
      .wb_ready      (wb_ready),
      .wb_stream     (wb_stream),
      .wb_slot       (wb_slot),
      .wb_basis      (wb_basis),
      .wb_large      (wb_large),
      .wb_none       (wb_none),
      .wb_toggle     (wb_toggle),
      .wb_done       (wb_done),
      .wb_done_stream(wb_done_stream),
      .wb_done_basis (wb_done_basis)
  );

endmodule
