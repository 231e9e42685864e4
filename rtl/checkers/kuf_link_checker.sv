// Tile link handshake checker

`include "kuf_defs.vh"

module kuf_link_checker (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_req,
    input logic [`KUF_MSG_W-1:0] s_data,
    input logic                  s_ack,
    input logic                  m_req,
    input logic [`KUF_MSG_W-1:0] m_data,
    input logic                  m_ack
);

  // The first sample after a reset would compare against values from inside it
  logic settled;
  always_ff @(posedge clk) settled <= rst_n;

  // Sending end 0, receiving end 1
  logic [1:0] req;
  logic [1:0] ack;
  logic [1:0][`KUF_MSG_W-1:0] data;

  assign req = {m_req, s_req};
  assign ack = {m_ack, s_ack};
  assign data = {m_data, s_data};

  for (genvar e = 0; e < 2; e++) begin : g_end
    localparam string END = e ? "receiver" : "sender";

    a_req_rise :
    assert property (@(posedge clk) disable iff (!rst_n || !settled) $rose(req[e]) |-> !$past(ack[e]))
    else $error("link %s: request raised before the previous acknowledge fell", END);

    a_req_fall :
    assert property (@(posedge clk) disable iff (!rst_n || !settled) $fell(req[e]) |-> $past(ack[e]))
    else $error("link %s: request dropped before it was acknowledged", END);

    a_ack_rise :
    assert property (@(posedge clk) disable iff (!rst_n || !settled) $rose(ack[e]) |-> $past(req[e]))
    else $error("link %s: acknowledge without a request", END);

    a_ack_fall :
    assert property (@(posedge clk) disable iff (!rst_n || !settled) $fell(ack[e]) |-> !$past(req[e]))
    else $error("link %s: acknowledge dropped while the request is high", END);

    a_data_stable :
    assert property (@(posedge clk) disable iff (!rst_n || !settled) $past(
        req[e]
    ) && !$past(
        ack[e]
    ) |-> data[e] == $past(
        data[e]
    ))
    else $error("link %s: data changed between request and acknowledge", END);
  end

  c_message :
  cover property (@(posedge clk) disable iff (!rst_n || !settled) $rose(m_ack));

endmodule

bind kuf_tile_link kuf_link_checker u_link_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .s_req (s_req),
    .s_data(s_data),
    .s_ack (s_ack),
    .m_req (m_req),
    .m_data(m_data),
    .m_ack (m_ack)
);

// A boundary cell is checked as a link whose far side never sends
bind kuf_boundary_cell kuf_link_checker u_link_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .s_req (lo_req),
    .s_data(lo_data),
    .s_ack (lo_ack),
    .m_req (li_req),
    .m_data(li_data),
    .m_ack (li_ack)
);
