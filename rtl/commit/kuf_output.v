// Correction output
//
// We turn each record held by the commit unit into AXI4-Stream beats, one
// beat per cycle. A full-mask record is a header beat and then the mask in
// 64-bit beats, a logical record is a single beat. The record is acknowledged
// when its last beat is taken, so the next record can follow in the next
// cycle. A skid register behind the output register keeps m_axis_tready out
// of the record handshake.

`include "kuf_defs.vh"

module kuf_output #(
    parameter MAX_DISTANCE = `KUF_MAX_DISTANCE
) (
    input wire clk,
    input wire rst_n,

    input  wire                                         rec_valid,
    output wire                                         rec_ready,
    input  wire [                    `KUF_STREAM_W-1:0] rec_stream,
    input  wire                                         rec_basis,
    input  wire                                         rec_last_basis,
    input  wire [                       `KUF_SEQ_W-1:0] rec_seq,
    input  wire                                         rec_logical,
    input  wire [                      `KUF_DIST_W-1:0] rec_distance,
    input  wire [`KUF_SIZE_DATA_BITS(MAX_DISTANCE)-1:0] rec_mask,
    input  wire                                         rec_flip,
    input  wire                                         rec_obs,

    output wire [     `KUF_AXIS_W-1:0] m_axis_tdata,
    output wire                        m_axis_tvalid,
    input  wire                        m_axis_tready,
    output wire                        m_axis_tlast,
    output wire [   `KUF_STREAM_W-1:0] m_axis_tid,
    output wire [`KUF_OUT_TUSER_W-1:0] m_axis_tuser,

    output wire                     sent_valid,
    output wire [`KUF_STREAM_W-1:0] sent_stream,
    output wire [   `KUF_SEQ_W-1:0] sent_seq
);

  localparam AXIS_W = `KUF_AXIS_W;
  localparam BEATS_MAX = `KUF_MASK_BEATS_MAX;
  localparam BEAT_W = $clog2(BEATS_MAX + 1);
  localparam MASK_PAD = AXIS_W << BEAT_W;
  localparam DIST_W = `KUF_DIST_W;
  localparam SEQ_W = `KUF_SEQ_W;

  localparam BEAT_FIELDS_W = AXIS_W + 2 + `KUF_STREAM_W + `KUF_OUT_TUSER_W;

  // Output and skid registers
  reg                         tvalid_reg;
  reg  [   BEAT_FIELDS_W-1:0] out_beat_reg;
  reg                         skid_valid_reg;
  reg  [   BEAT_FIELDS_W-1:0] skid_beat_reg;
  reg  [          BEAT_W-1:0] beat_reg;

  wire                        beat_ready;
  wire                        beat_take;
  wire                        out_free;
  wire [        2*DIST_W-1:0] mask_beats;
  wire                        last_beat;
  wire [        MASK_PAD-1:0] mask_pad;
  wire [          BEAT_W-1:0] mask_beat;
  reg  [          AXIS_W-1:0] beat_data;
  wire [   BEAT_FIELDS_W-1:0] beat_fields;
  wire [`KUF_OUT_TUSER_W-1:0] beat_user;
  wire [        2*DIST_W-1:0] distance_square;
  wire                        out_last;
  wire                        out_last_basis;

  // Sent rounds
  reg                         in_packet_reg;
  reg                         sent_valid_reg;
  reg  [           SEQ_W-1:0] packet_seq_reg;
  reg  [   `KUF_STREAM_W-1:0] packet_stream_reg;
  wire                        port_take;

  // Mask beats are ceil(d * d / 64)
  assign distance_square = rec_distance * rec_distance;
  assign mask_beats = (distance_square + (AXIS_W - 1)) >> $clog2(AXIS_W);

  // Beat handshake: ready comes from the skid register only
  assign beat_ready = rst_n && !skid_valid_reg;
  assign beat_take = rec_valid && beat_ready;
  assign out_free = !tvalid_reg || m_axis_tready;
  assign last_beat = rec_logical || ({{(2 * DIST_W - BEAT_W) {1'b0}}, beat_reg} == mask_beats);
  assign rec_ready = beat_take && last_beat;

  assign mask_pad = {{(MASK_PAD - `KUF_SIZE_DATA_BITS(MAX_DISTANCE)) {1'b0}}, rec_mask};
  assign mask_beat = beat_reg - 1'b1;

  // Beat contents
  always @(*) begin
    beat_data = {AXIS_W{1'b0}};
    if (rec_logical) begin
      beat_data[SEQ_W-1:0] = rec_seq;
      beat_data[SEQ_W] = rec_flip;
      beat_data[SEQ_W+1] = rec_obs;
    end else if (beat_reg == {BEAT_W{1'b0}}) begin
      beat_data[SEQ_W-1:0] = rec_seq;
      beat_data[SEQ_W+DIST_W-1:SEQ_W] = rec_distance;
    end else begin
      beat_data = mask_pad[mask_beat*AXIS_W+:AXIS_W];
    end
  end

  assign beat_user[`KUF_OUT_U_BASIS] = rec_basis;
  assign beat_user[`KUF_OUT_U_KIND] = rec_logical ? `KUF_REC_LOGICAL : `KUF_REC_MASK;
  assign beat_fields = {beat_data, last_beat, rec_last_basis, rec_stream, beat_user};

  // Beat counter
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= {BEAT_W{1'b0}};
    end else if (beat_take) begin
      beat_reg <= last_beat ? {BEAT_W{1'b0}} : beat_reg + 1'b1;
    end
  end

  // A beat taken while the output register is held waits in the skid
  // register, which drains first.
  always @(posedge clk) begin
    if (!rst_n) begin
      tvalid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else begin
      if (out_free) begin
        tvalid_reg <= skid_valid_reg || beat_take;
      end
      if (out_free) begin
        skid_valid_reg <= 1'b0;
      end else if (beat_take) begin
        skid_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (out_free) begin
      out_beat_reg <= skid_valid_reg ? skid_beat_reg : beat_fields;
    end
    if (beat_take && !out_free) begin
      skid_beat_reg <= beat_fields;
    end
  end

  // The beat registers have no reset, so TLAST is qualified to stay known
  // through reset
  assign m_axis_tvalid = rst_n && tvalid_reg;
  assign m_axis_tlast = tvalid_reg && out_last;
  assign {m_axis_tdata, out_last, out_last_basis, m_axis_tid, m_axis_tuser} = out_beat_reg;

  // Sent rounds: the round is taken from the header beat and reported the
  // cycle after the last beat of a last-basis record leaves the port.
  assign port_take = tvalid_reg && m_axis_tready;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_packet_reg  <= 1'b0;
      sent_valid_reg <= 1'b0;
    end else begin
      if (port_take) begin
        in_packet_reg <= !out_last;
      end
      sent_valid_reg <= port_take && out_last && out_last_basis;
    end
  end

  always @(posedge clk) begin
    if (port_take && !in_packet_reg) begin
      packet_seq_reg <= m_axis_tdata[SEQ_W-1:0];
      packet_stream_reg <= m_axis_tid;
    end
  end

  assign sent_valid  = sent_valid_reg;
  assign sent_stream = packet_stream_reg;
  assign sent_seq    = packet_seq_reg;

endmodule
