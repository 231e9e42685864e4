`include "kuf_defs.vh"

// One direction of a tile-to-tile link through LINK_SLICES retiming slices
module kuf_tile_link #(
    parameter LINK_SLICES = 0
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                  clk,
    input  wire                  rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                  s_req,
    input  wire [`KUF_MSG_W-1:0] s_data,
    output wire                  s_ack,
    output wire                  m_req,
    output wire [`KUF_MSG_W-1:0] m_data,
    input  wire                  m_ack
);

  wire [LINK_SLICES:0] req_chain;
  wire [LINK_SLICES:0] ack_chain;
  wire [(LINK_SLICES+1)*`KUF_MSG_W-1:0] data_chain;

  assign req_chain[0] = s_req;
  assign data_chain[0+:`KUF_MSG_W] = s_data;
  assign s_ack = ack_chain[0];

  genvar stage;
  generate
    for (stage = 0; stage < LINK_SLICES; stage = stage + 1) begin : g_slice
      kuf_link_slice u_slice (
          .clk   (clk),
          .rst_n (rst_n),
          .s_req (req_chain[stage]),
          .s_data(data_chain[stage*`KUF_MSG_W+:`KUF_MSG_W]),
          .s_ack (ack_chain[stage]),
          .m_req (req_chain[stage+1]),
          .m_data(data_chain[(stage+1)*`KUF_MSG_W+:`KUF_MSG_W]),
          .m_ack (ack_chain[stage+1])
      );
    end
  endgenerate

  assign m_req = req_chain[LINK_SLICES];
  assign m_data = data_chain[LINK_SLICES*`KUF_MSG_W+:`KUF_MSG_W];
  assign ack_chain[LINK_SLICES] = m_ack;

endmodule
