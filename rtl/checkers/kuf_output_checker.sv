// Correction output checker

`include "kuf_defs.vh"

module kuf_output_checker #(
    parameter MAX_DISTANCE = `KUF_MAX_DISTANCE
) (
    input logic clk,
    input logic rst_n,

    input logic                     rec_valid,
    input logic                     rec_ready,
    input logic [`KUF_STREAM_W-1:0] rec_stream,
    input logic                     rec_last_basis,
    input logic [   `KUF_SEQ_W-1:0] rec_seq,
    input logic [$clog2(`KUF_MASK_BEATS_MAX+1)-1:0] beat_reg,

    input logic [     `KUF_AXIS_W-1:0] m_axis_tdata,
    input logic                        m_axis_tvalid,
    input logic                        m_axis_tready,
    input logic                        m_axis_tlast,
    input logic [   `KUF_STREAM_W-1:0] m_axis_tid,
    input logic [`KUF_OUT_TUSER_W-1:0] m_axis_tuser,

    input logic                     sent_valid,
    input logic [`KUF_STREAM_W-1:0] sent_stream,
    input logic [   `KUF_SEQ_W-1:0] sent_seq
);

  localparam SEQ_W = `KUF_SEQ_W;
  localparam DIST_W = `KUF_DIST_W;
  localparam AXIS_W = `KUF_AXIS_W;

  logic beat_fire;
  assign beat_fire = m_axis_tvalid && m_axis_tready;

  // Nothing offered in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid);

  // Full rate: a record offered while the port takes beats gives a beat in the next cycle
  a_full_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && m_axis_tready |=> m_axis_tvalid);

  // AXI4-Stream: valid held and payload stable until ready
  a_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid &&
      $stable(
      {m_axis_tdata, m_axis_tlast, m_axis_tid, m_axis_tuser}
  ));

  // Packet framing: stream and user bits constant, beat count by kind
  logic                        in_packet_reg;
  logic [                 3:0] beats_reg;
  logic [          DIST_W-1:0] distance_reg;
  logic [   `KUF_STREAM_W-1:0] tid_reg;
  logic [`KUF_OUT_TUSER_W-1:0] tuser_reg;
  logic [          DIST_W-1:0] distance_now;
  logic [                 3:0] beats_now;
  logic [        2*DIST_W-1:0] expected_mask_beats;

  assign distance_now = in_packet_reg ? distance_reg : m_axis_tdata[SEQ_W+:DIST_W];
  assign beats_now = in_packet_reg ? beats_reg + 1'b1 : 4'd1;
  assign expected_mask_beats = (distance_now * distance_now + (AXIS_W - 1)) >> $clog2(AXIS_W);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet_reg <= 1'b0;
      beats_reg <= '0;
    end else if (beat_fire) begin
      in_packet_reg <= !m_axis_tlast;
      beats_reg <= beats_now;
      if (!in_packet_reg) begin
        distance_reg <= m_axis_tdata[SEQ_W+:DIST_W];
        tid_reg <= m_axis_tid;
        tuser_reg <= m_axis_tuser;
      end
    end
  end

  a_packet_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire && in_packet_reg |-> m_axis_tid == tid_reg && m_axis_tuser == tuser_reg);

  a_logical_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire && m_axis_tuser[`KUF_OUT_U_KIND] == `KUF_REC_LOGICAL |-> m_axis_tlast &&
      !in_packet_reg && m_axis_tdata[`KUF_AXIS_W-1:SEQ_W+2] == '0);

  a_header_distance :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire && !in_packet_reg && m_axis_tuser[`KUF_OUT_U_KIND] == `KUF_REC_MASK |->
      m_axis_tdata[SEQ_W+:DIST_W] >= `KUF_DIST_MIN &&
      m_axis_tdata[SEQ_W+:DIST_W] <= MAX_DISTANCE &&
      m_axis_tdata[`KUF_AXIS_W-1:SEQ_W+DIST_W] == '0);

  a_mask_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire && m_axis_tuser[`KUF_OUT_U_KIND] == `KUF_REC_MASK |->
      m_axis_tlast == ({6'd0, beats_now} == expected_mask_beats + 1'b1));

  // Every record leaves as exactly one packet. A record is taken with its
  // last beat, which can wait in the skid register behind another record's
  // last beat, so two records can be open.
  logic [1:0] open_records_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_records_reg <= '0;
    end else begin
      open_records_reg <= open_records_reg + {1'b0, rec_valid && rec_ready} -
          {1'b0, beat_fire && m_axis_tlast};
    end
  end

  a_record_packets :
  assert property (@(posedge clk) disable iff (!rst_n) open_records_reg <= 2'd2);

  a_no_stray_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire && m_axis_tlast |-> open_records_reg != 2'd0);

  c_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);

  // Taken records in port order, so the packet that ends on the port names its round
  logic [`KUF_STREAM_W-1:0] taken_stream_reg  [3];
  logic                     taken_last_reg    [3];
  logic [   `KUF_SEQ_W-1:0] taken_seq_reg     [3];
  logic [              1:0] taken_count_reg;
  logic                     expect_sent_reg;
  logic [`KUF_STREAM_W-1:0] expect_stream_reg;
  logic [   `KUF_SEQ_W-1:0] expect_seq_reg;
  logic                     packet_end;
  logic                     record_in;
  logic [              1:0] record_slot;

  assign packet_end  = beat_fire && m_axis_tlast;
  assign record_in   = rec_valid && rec_ready;
  assign record_slot = taken_count_reg - {1'b0, packet_end};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_count_reg <= '0;
      expect_sent_reg <= 1'b0;
    end else begin
      expect_sent_reg <= packet_end && taken_count_reg != '0 && taken_last_reg[0];
      if (packet_end) begin
        expect_stream_reg <= taken_stream_reg[0];
        expect_seq_reg <= taken_seq_reg[0];
        taken_stream_reg[0] <= taken_stream_reg[1];
        taken_last_reg[0] <= taken_last_reg[1];
        taken_seq_reg[0] <= taken_seq_reg[1];
        taken_stream_reg[1] <= taken_stream_reg[2];
        taken_last_reg[1] <= taken_last_reg[2];
        taken_seq_reg[1] <= taken_seq_reg[2];
      end
      if (record_in) begin
        taken_stream_reg[record_slot] <= rec_stream;
        taken_last_reg[record_slot] <= rec_last_basis;
        taken_seq_reg[record_slot] <= rec_seq;
      end
      taken_count_reg <= record_slot + {1'b0, record_in};
    end
  end

  // Sent only in the cycle after the TLAST transfer of a last-basis record, with its round
  a_sent_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) sent_valid |-> $past(packet_end));

  a_sent_exact :
  assert property (@(posedge clk) disable iff (!rst_n) sent_valid == expect_sent_reg);

  a_sent_round :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_valid |-> sent_stream == expect_stream_reg && sent_seq == expect_seq_reg);

  // Reset edges seen in a row; the count starts at zero so that the first
  // edge, before any reset has acted on the random start state, is not checked
  int unsigned reset_edges = 0;
  always @(posedge clk) reset_edges <= !rst_n ? reset_edges + 1 : 0;

  a_sent_reset :
  assert property (@(posedge clk) reset_edges != 0 |-> !sent_valid);

  // A record withdrawn by a mark read after some of its beats have left
  c_record_paused :
  cover property (@(posedge clk) disable iff (!rst_n)
      rec_valid && !rec_ready ##1 !rec_valid && beat_reg != '0);

  c_sent_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready && m_axis_tlast && taken_last_reg[0]);

endmodule

bind kuf_output kuf_output_checker #(
    .MAX_DISTANCE(MAX_DISTANCE)
) u_output_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .rec_valid     (rec_valid),
    .rec_ready     (rec_ready),
    .rec_stream    (rec_stream),
    .rec_last_basis(rec_last_basis),
    .rec_seq       (rec_seq),
    .beat_reg      (beat_reg),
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
