// Syndrome ingest checker

`include "kuf_defs.vh"

module kuf_ingest_checker #(
    parameter MAX_DISTANCE = `KUF_MAX_DISTANCE,
    parameter MAX_WINDOW   = `KUF_MAX_WINDOW,
    parameter USED_W       = 7,
    parameter SLOT_INDEX_W = 6,
    parameter TILES        = `KUF_TILES,
    parameter DATA_BITS    = `KUF_DATA_BITS,
    parameter SMALL_HELD_W = `KUF_SMALL_DATA_BITS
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
    input logic [                     `KUF_DIST_W-1:0] pend_distance,
    input logic [                     `KUF_DIST_W-1:0] fmt_distance,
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
    input logic                                        leak_round,
    input logic                                        eor_mark_valid,
    input logic                                        rel_valid,
    input logic [                   `KUF_STREAM_W-1:0] rel_stream,
    input logic [                    `KUF_LAYER_W-1:0] rel_count,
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
    input logic                           write_finish,

    input logic [                              4:0] beat_reg,
    input logic                                     hold_round_reg,
    input logic                                     hold_erasure_reg,
    input logic                                     hold_leak_reg,
    input logic [                  `KUF_DIST_W-1:0] hold_distance_reg,
    input logic                                     hold_ref_valid,
    input logic [                    DATA_BITS-1:0] e_packet,
    input logic [                    DATA_BITS-1:0] leak_data,
    input logic [                    DATA_BITS-1:0] flag_packet,
    input logic [                    DATA_BITS-1:0] held_select,
    input logic [                    DATA_BITS-1:0] held_large_reg,
    input logic [(`KUF_STREAMS-1)*SMALL_HELD_W-1:0] held_small_reg,
    input logic                                     write_fresh_reg,
    input logic [                              1:0] write_row_reg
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

  // Switch held for buffered rounds alone
  localparam LARGE_BUILD = (MAX_DISTANCE > `KUF_SMALL_DIST_MAX);

  logic layout_change;
  logic switch_idle;

  assign layout_change = LARGE_BUILD &&
      ((pend_distance > `KUF_SMALL_DIST_MAX) != (fmt_distance > `KUF_SMALL_DIST_MAX));
  assign switch_idle = run_open_reg == '0 && epoch_free && !hold_full_reg && !write_full_reg &&
      !rnd_valid && !eor_mark_valid;

  c_layout_switch_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready && first_beat && pend_valid && pend_format && switch_idle &&
      layout_change && used_reg != '0);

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

  // Buffer row owners. A row stays live until the releases of its stream pass
  // the round last written to it, whichever layout wrote it.
  localparam ROWS = `KUF_SIZE_BUF_ROWS(MAX_WINDOW);

  logic [         ROWS-1:0] row_written_reg;
  logic [`KUF_STREAM_W-1:0] row_stream_reg   [        ROWS];
  logic [   `KUF_SEQ_W-1:0] row_seq_reg      [        ROWS];
  logic [   `KUF_SEQ_W-1:0] accepted_reg     [`KUF_STREAMS];
  logic [   `KUF_SEQ_W-1:0] released_reg     [`KUF_STREAMS];
  logic [`KUF_STREAM_W-1:0] hold_owner_reg;
  logic [   `KUF_SEQ_W-1:0] hold_seq_reg;
  logic [`KUF_STREAM_W-1:0] writer_owner_reg;
  logic [   `KUF_SEQ_W-1:0] writer_seq_reg;
  logic                     row_write;

  assign row_write = bw_valid && bw_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_written_reg <= '0;
      for (int s = 0; s < `KUF_STREAMS; s++) begin
        accepted_reg[s] <= '0;
        released_reg[s] <= '0;
      end
    end else begin
      if (accept) accepted_reg[beat_stream] <= accepted_reg[beat_stream] + 1'b1;
      if (rel_valid) released_reg[rel_stream] <= released_reg[rel_stream] + `KUF_SEQ_W'(rel_count);
      if (row_write) row_written_reg[bw_addr] <= 1'b1;
    end
  end

  // Sequence numbers through the holding stage and the writer
  always_ff @(posedge clk) begin
    if (accept) begin
      hold_owner_reg <= beat_stream;
      hold_seq_reg   <= accepted_reg[beat_stream];
    end
    if (transfer) begin
      writer_owner_reg <= hold_owner_reg;
      writer_seq_reg   <= hold_seq_reg;
    end
    if (row_write) begin
      row_stream_reg[bw_addr] <= writer_owner_reg;
      row_seq_reg[bw_addr]    <= writer_seq_reg;
    end
  end

  // Target row of a write
  logic        [`KUF_STREAM_W-1:0] target_stream;
  logic        [   `KUF_SEQ_W-1:0] target_seq;
  logic signed [   `KUF_SEQ_W-1:0] target_lead;
  logic                            target_live;
  logic                            target_own;

  assign target_stream = row_stream_reg[bw_addr];
  assign target_seq = row_seq_reg[bw_addr];
  assign target_lead = target_seq - released_reg[target_stream];
  assign target_live = row_written_reg[bw_addr] && target_lead >= 0;
  assign target_own = (target_stream == writer_owner_reg) && (target_seq == writer_seq_reg);

  a_row_not_live :
  assert property (@(posedge clk) disable iff (!rst_n) row_write |-> !target_live || target_own);

  // Leakage flags. The held flags change only at a round's hand-over and
  // count only while the stream's reference is valid.
  logic hand_over;
  assign hand_over = transfer && hold_round_reg;

  a_held_at_hand_over :
  assert property (@(posedge clk) disable iff (!rst_n) !hand_over |=> $stable(
      {held_large_reg, held_small_reg}
  ));

  a_held_invalid_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      hand_over && !hold_ref_valid |->
      (flag_packet & ~leak_data & ~(hold_erasure_reg ? e_packet : '0)) == '0);

  a_flags_or :
  assert property (@(posedge clk) disable iff (!rst_n)
      hand_over |-> flag_packet == ((hold_erasure_reg ? e_packet : '0) | leak_data |
      (hold_ref_valid ? held_select : '0)));

  a_leak_off_no_data :
  assert property (@(posedge clk) disable iff (!rst_n) !hold_leak_reg |-> leak_data == '0);

  // The shared tile muxes map the measure-qubit flags in the cycle after a
  // hand-over, which is never another round's hand-over
  a_fresh_not_hand_over :
  assert property (@(posedge clk) disable iff (!rst_n) write_fresh_reg |-> !hand_over);

  a_fresh_distance :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_fresh_reg |-> hold_distance_reg == $past(
      hold_distance_reg
  ));

  a_beat_range :
  assert property (@(posedge clk) disable iff (!rst_n) beat_reg <= 5'd22);

  // LEAK of the round in the writer
  logic writer_leak_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) writer_leak_reg <= 1'b0;
    else if (transfer) writer_leak_reg <= hold_leak_reg;
  end

  a_measure_off_small :
  assert property (@(posedge clk) disable iff (!rst_n)
      bw_valid && !write_large_reg && !writer_leak_reg |->
      bw_data[`KUF_SMALL_MX_LSB+:2*`KUF_SMALL_ROWS*`KUF_SMALL_SLOTS] == '0);

  a_measure_off_row3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      bw_valid && write_large_reg && !writer_leak_reg && write_row_reg == `KUF_LARGE_ROW_M |->
      bw_data == '0);

  a_measure_off_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      bw_valid && write_large_reg && !writer_leak_reg && write_row_reg == `KUF_LARGE_ROW_Z |->
      bw_data[`KUF_BUF_DATA_W-1:`KUF_LARGE_MZ_TAIL_LSB] == '0);

  a_leak_round_notice :
  assert property (@(posedge clk) disable iff (!rst_n) leak_round |-> rnd_valid);

  a_leak_round_mode :
  assert property (@(posedge clk) disable iff (!rst_n) leak_round |-> $past(writer_leak_reg));

  c_leak_round :
  cover property (@(posedge clk) disable iff (!rst_n) leak_round);

  c_leak_round_quiet :
  cover property (@(posedge clk) disable iff (!rst_n) rnd_valid && !leak_round && $past(
      writer_leak_reg
  ));

  c_held_applied :
  cover property (@(posedge clk) disable iff (!rst_n) hand_over && hold_ref_valid && |held_select);

  c_held_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) hand_over && !hold_ref_valid && |held_select);

  c_fresh_row :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_fresh_reg && bw_valid && bw_ready && !write_large_reg);

  c_fresh_mark :
  cover property (@(posedge clk) disable iff (!rst_n) write_fresh_reg && transfer && !hold_round_reg);

  c_z_tail_and_spill :
  cover property (@(posedge clk) disable iff (!rst_n)
      bw_valid && bw_ready && write_large_reg && write_row_reg == `KUF_LARGE_ROW_Z &&
      |bw_data[`KUF_BUF_DATA_W-1:`KUF_LARGE_MZ_TAIL_LSB] &&
      |bw_data[`KUF_LARGE_MZ_TAIL_LSB-1:TILES]);

  c_longest_packet :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && s_axis_tready && s_axis_tlast && beat_reg == 5'd21 && accept);

  always_comb begin
    if (!rst_n) begin
      a_reset_ready : assert (!s_axis_tready);
    end
  end

endmodule

bind kuf_ingest kuf_ingest_checker #(
    .MAX_DISTANCE(MAX_DISTANCE),
    .MAX_WINDOW  (MAX_WINDOW),
    .USED_W      (USED_W),
    .SLOT_INDEX_W(SLOT_INDEX_W),
    .TILES       (TILES),
    .DATA_BITS   (DATA_BITS),
    .SMALL_HELD_W(SMALL_HELD_W)
) u_ingest_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_tdata     (s_axis_tdata),
    .s_axis_tvalid    (s_axis_tvalid),
    .s_axis_tready    (s_axis_tready),
    .s_axis_tlast     (s_axis_tlast),
    .s_axis_tid       (s_axis_tid),
    .s_axis_tuser     (s_axis_tuser),
    .epoch_open       (epoch_open),
    .pend_valid       (pend_valid),
    .pend_format      (pend_format),
    .pend_distance    (pend_distance),
    .fmt_distance     (fmt_distance),
    .epoch_free       (epoch_free),
    .epoch_next       (epoch_next),
    .packet_start     (packet_start),
    .fmt_epoch        (fmt_epoch),
    .ingest_epoch_use (ingest_epoch_use),
    .bw_valid         (bw_valid),
    .bw_addr          (bw_addr),
    .bw_data          (bw_data),
    .bw_ready         (bw_ready),
    .rnd_valid        (rnd_valid),
    .leak_round       (leak_round),
    .eor_mark_valid   (eor_mark_valid),
    .rel_valid        (rel_valid),
    .rel_stream       (rel_stream),
    .rel_count        (rel_count),
    .drop_overflow    (drop_overflow),
    .drop_framing     (drop_framing),
    .first_beat       (first_beat),
    .pkt_epoch_reg    (pkt_epoch_reg),
    .run_open_reg     (run_open_reg),
    .accept           (accept),
    .overflow         (overflow),
    .framing          (framing),
    .beat_stream      (beat_stream),
    .used_reg         (used_reg),
    .hold_full_reg    (hold_full_reg),
    .transfer         (transfer),
    .write_full_reg   (write_full_reg),
    .write_round_reg  (write_round_reg),
    .write_large_reg  (write_large_reg),
    .write_finish     (write_finish),
    .beat_reg         (beat_reg),
    .hold_round_reg   (hold_round_reg),
    .hold_erasure_reg (hold_erasure_reg),
    .hold_leak_reg    (hold_leak_reg),
    .hold_distance_reg(hold_distance_reg),
    .hold_ref_valid   (hold_ref_valid),
    .e_packet         (e_section_reg[DATA_BITS-1:0]),
    .leak_data        (leak_data),
    .flag_packet      (flag_packet),
    .held_select      (held_select),
    .held_large_reg   (held_large_reg),
    .held_small_reg   (held_small_reg),
    .write_fresh_reg  (write_fresh_reg),
    .write_row_reg    (write_row_reg)
);
