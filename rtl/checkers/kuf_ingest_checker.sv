// Syndrome ingest checker

`include "kuf_defs.vh"

module kuf_ingest_checker #(
    parameter MAX_WINDOW   = `KUF_MAX_WINDOW,
    parameter USED_W       = 7,
    parameter SLOT_INDEX_W = 6
) (
    input logic clk,
    input logic rst_n,

    input logic [                     `KUF_AXIS_W-1:0] s_axis_tdata,
    input logic                                        s_axis_tvalid,
    input logic                                        s_axis_tready,
    input logic                                        s_axis_tlast,
    input logic [                   `KUF_STREAM_W-1:0] s_axis_tid,
    input logic [                 `KUF_IN_TUSER_W-1:0] s_axis_tuser,
    input logic                                        epoch_open,
    input logic                                        pend_valid,
    input logic                                        pend_format,
    input logic                                        epoch_free,
    input logic [                    `KUF_EPOCH_W-1:0] epoch_next,
    input logic                                        packet_start,
    input logic [                    `KUF_EPOCH_W-1:0] fmt_epoch,
    input logic [                     `KUF_EPOCHS-1:0] ingest_epoch_use,
    input logic                                        bw_valid,
    input logic [`KUF_SIZE_BUF_ADDR_W(MAX_WINDOW)-1:0] bw_addr,
    input logic [                 `KUF_BUF_DATA_W-1:0] bw_data,
    input logic                                        bw_ready,
    input logic                                        rnd_valid,
    input logic                                        eor_mark_valid,
    input logic                                        drop_overflow,
    input logic                                        drop_framing,

    input logic                           first_beat,
    input logic [       `KUF_EPOCH_W-1:0] pkt_epoch_reg,
    input logic [       `KUF_STREAMS-1:0] run_open_reg,
    input logic                           accept,
    input logic                           overflow,
    input logic                           framing,
    input logic [      `KUF_STREAM_W-1:0] beat_stream,
    input logic [`KUF_STREAMS*USED_W-1:0] used_reg,
    input logic                           hold_full_reg,
    input logic                           transfer,
    input logic                           write_full_reg,
    input logic                           write_round_reg,
    input logic                           write_large_reg,
    input logic                           write_finish
);

  // Input handshake holds (the sender's duty)
  a_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid &&
      $stable(
      {s_axis_tdata, s_axis_tlast, s_axis_tid, s_axis_tuser}
  ));

  a_bw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      bw_valid && !bw_ready |=> bw_valid && $stable(
      {bw_addr, bw_data}
  ));

  // One outcome per packet
  a_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({accept, overflow, framing}));

  a_drop_pulses :
  assert property (@(posedge clk) disable iff (!rst_n) !(drop_overflow && drop_framing));

  a_notice_or_mark :
  assert property (@(posedge clk) disable iff (!rst_n) !(rnd_valid && eor_mark_valid));

  // Epoch openings: only at an accepted first beat with a set pending, and
  // with or without a format change into an entry that no round carries
  a_open_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      epoch_open |-> s_axis_tvalid && s_axis_tready && first_beat && pend_valid);

  a_open_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      epoch_open |-> epoch_free && !ingest_epoch_use[epoch_next]);

  a_packet_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      packet_start == (s_axis_tvalid && s_axis_tready && first_beat));

  a_open_format_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      epoch_open && pend_format |-> run_open_reg == '0);

  // A set without a format change opens at the next accepted first beat and
  // holds no packet: only a full holding stage stops such a beat.
  a_in_place_opens :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && s_axis_tready && first_beat && pend_valid && !pend_format |-> epoch_open);

  a_in_place_no_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready && first_beat && pend_valid && !pend_format |->
      hold_full_reg && !transfer);

  // Every packet carries the epoch current at its first beat, or the one it
  // opens
  a_packet_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && s_axis_tready && first_beat |=>
      pkt_epoch_reg == $past(
      epoch_open ? epoch_next : fmt_epoch
  ));

  a_packet_epoch_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      !first_beat |-> ingest_epoch_use[pkt_epoch_reg]);

  // Slot accounting: never more rounds than slots
  genvar stream;
  generate
    for (stream = 0; stream < `KUF_STREAMS; stream++) begin : g_stream
      a_used_bound :
      assert property (@(posedge clk) disable iff (!rst_n) used_reg[stream*USED_W+:USED_W] <=
      `KUF_SIZE_ROUND_SLOTS(MAX_WINDOW)
      );
    end
  endgenerate

  a_accept_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> used_reg[beat_stream*USED_W+:USED_W] <
  `KUF_SIZE_ROUND_SLOTS(MAX_WINDOW)
  );

  a_hold_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_full_reg && !transfer |=> hold_full_reg);

  // No round half-written: every row of a round is written before its notice.
  logic [2:0] rows_reg;
  always_ff @(posedge clk) begin
    if (!rst_n || !write_full_reg || write_finish) rows_reg <= '0;
    else if (bw_valid && bw_ready) rows_reg <= rows_reg + 3'd1;
  end

  a_round_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_finish && write_round_reg |-> rows_reg + 3'd1 == (write_large_reg ? 3'd4 : 3'd1));

  a_writer_keeps_round :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_full_reg && !write_finish |=> write_full_reg);

  a_notice_after_round :
  assert property (@(posedge clk) disable iff (!rst_n) rnd_valid |-> $past(
      write_finish && write_round_reg
  ));

  always_comb begin
    if (!rst_n) begin
      a_reset_ready : assert (!s_axis_tready);
    end
  end

endmodule

bind kuf_ingest kuf_ingest_checker #(
    .MAX_WINDOW  (MAX_WINDOW),
    .USED_W      (USED_W),
    .SLOT_INDEX_W(SLOT_INDEX_W)
) u_ingest_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axis_tdata    (s_axis_tdata),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .s_axis_tlast    (s_axis_tlast),
    .s_axis_tid      (s_axis_tid),
    .s_axis_tuser    (s_axis_tuser),
    .epoch_open      (epoch_open),
    .pend_valid      (pend_valid),
    .pend_format     (pend_format),
    .epoch_free      (epoch_free),
    .epoch_next      (epoch_next),
    .packet_start    (packet_start),
    .fmt_epoch       (fmt_epoch),
    .ingest_epoch_use(ingest_epoch_use),
    .bw_valid        (bw_valid),
    .bw_addr         (bw_addr),
    .bw_data         (bw_data),
    .bw_ready        (bw_ready),
    .rnd_valid       (rnd_valid),
    .eor_mark_valid  (eor_mark_valid),
    .drop_overflow   (drop_overflow),
    .drop_framing    (drop_framing),
    .first_beat      (first_beat),
    .pkt_epoch_reg   (pkt_epoch_reg),
    .run_open_reg    (run_open_reg),
    .accept          (accept),
    .overflow        (overflow),
    .framing         (framing),
    .beat_stream     (beat_stream),
    .used_reg        (used_reg),
    .hold_full_reg   (hold_full_reg),
    .transfer        (transfer),
    .write_full_reg  (write_full_reg),
    .write_round_reg (write_round_reg),
    .write_large_reg (write_large_reg),
    .write_finish    (write_finish)
);
