`include "kuf_defs.vh"

// Retiming slice of one link direction. Request and data move forward one
// cycle and the acknowledge moves back one cycle. The data register needs no
// hold because the upstream data is stable until the delayed acknowledge
// rises, which is one cycle after the downstream acknowledge.
module kuf_link_slice (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  s_req,
    input  wire [`KUF_MSG_W-1:0] s_data,
    output wire                  s_ack,
    output wire                  m_req,
    output wire [`KUF_MSG_W-1:0] m_data,
    input  wire                  m_ack
);

  reg                  req_reg;
  reg                  ack_reg;
  reg [`KUF_MSG_W-1:0] data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_reg <= 1'b0;
      ack_reg <= 1'b0;
    end else begin
      req_reg <= s_req;
      ack_reg <= m_ack;
    end
  end

  always @(posedge clk) begin
    data_reg <= s_data;
  end

  assign m_req  = req_reg;
  assign m_data = data_reg;
  assign s_ack  = ack_reg;

endmodule
