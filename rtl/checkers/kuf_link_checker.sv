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

  // Sending end
  a_s_req_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(s_req) |-> !$past(s_ack))
  else $error("link: request raised before the previous acknowledge fell");

  a_s_req_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(s_req) |-> $past(s_ack))
  else $error("link: request dropped before it was acknowledged");

  a_s_ack_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(s_ack) |-> $past(s_req))
  else $error("link: acknowledge without a request");

  a_s_ack_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(s_ack) |-> !$past(s_req))
  else $error("link: acknowledge dropped while the request is high");

  a_s_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      s_req
  ) && !$past(
      s_ack
  ) |-> s_data == $past(
      s_data
  ))
  else $error("link: data changed between request and acknowledge");

  // Receiving end
  a_m_req_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(m_req) |-> !$past(m_ack))
  else $error("link: request raised before the previous acknowledge fell at the receiver");

  a_m_req_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(m_req) |-> $past(m_ack))
  else $error("link: request dropped before it was acknowledged at the receiver");

  a_m_ack_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(m_ack) |-> $past(m_req))
  else $error("link: receiver acknowledged without a request");

  a_m_ack_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(m_ack) |-> !$past(m_req))
  else $error("link: receiver dropped acknowledge while the request is high");

  a_m_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      m_req
  ) && !$past(
      m_ack
  ) |-> m_data == $past(
      m_data
  ))
  else $error("link: data changed between request and acknowledge at the receiver");

  c_message :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(m_ack));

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
