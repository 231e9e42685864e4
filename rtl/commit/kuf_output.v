// Correction output
//
// We turn each record held by the commit unit into AXI4-Stream beats through
// one registered output stage. A full-mask record is a header beat and then
// the mask in 64-bit beats, a logical record is a single beat. The record is
// acknowledged when its last beat enters the output register.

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
    output wire [`KUF_OUT_TUSER_W-1:0] m_axis_tuser
);

  localparam AXIS_W = `KUF_AXIS_W;
  localparam BEATS_MAX = `KUF_MASK_BEATS_MAX;
  localparam BEAT_W = $clog2(BEATS_MAX + 1);
  localparam MASK_PAD = AXIS_W << BEAT_W;
  localparam DIST_W = `KUF_DIST_W;
  localparam SEQ_W = `KUF_SEQ_W;

  reg  [          AXIS_W-1:0] tdata_reg;
  reg                         tvalid_reg;
  reg                         tlast_reg;
  reg  [   `KUF_STREAM_W-1:0] tid_reg;
  reg  [`KUF_OUT_TUSER_W-1:0] tuser_reg;
  reg  [          BEAT_W-1:0] beat_reg;

  wire                        slot_free;
  wire                        load;
  wire [        2*DIST_W-1:0] mask_beats;
  wire                        last_beat;
  wire [        MASK_PAD-1:0] mask_pad;
  wire [          BEAT_W-1:0] mask_beat;
  reg  [          AXIS_W-1:0] beat_data;
  wire [        2*DIST_W-1:0] distance_square;

  // Mask beats are ceil(d * d / 64)
  assign distance_square = rec_distance * rec_distance;
  assign mask_beats = (distance_square + (AXIS_W - 1)) >> $clog2(AXIS_W);

  assign slot_free = !tvalid_reg || m_axis_tready;
  assign load = rec_valid && slot_free;
  assign last_beat = rec_logical || ({{(2 * DIST_W - BEAT_W) {1'b0}}, beat_reg} == mask_beats);
  assign rec_ready = rst_n && load && last_beat;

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

  always @(posedge clk) begin
    if (!rst_n) begin
      tvalid_reg <= 1'b0;
      beat_reg   <= {BEAT_W{1'b0}};
    end else begin
      if (load) begin
        tvalid_reg <= 1'b1;
      end else if (m_axis_tready) begin
        tvalid_reg <= 1'b0;
      end
      if (load) begin
        beat_reg <= last_beat ? {BEAT_W{1'b0}} : beat_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      tdata_reg <= beat_data;
      tlast_reg <= last_beat;
      tid_reg <= rec_stream;
      tuser_reg[`KUF_OUT_U_BASIS] <= rec_basis;
      tuser_reg[`KUF_OUT_U_KIND] <= rec_logical ? `KUF_REC_LOGICAL : `KUF_REC_MASK;
    end
  end

  assign m_axis_tvalid = rst_n && tvalid_reg;
  assign m_axis_tdata = tdata_reg;
  assign m_axis_tlast = tlast_reg;
  assign m_axis_tid = tid_reg;
  assign m_axis_tuser = tuser_reg;

endmodule
