`include "kuf_defs.vh"

// Terminates a tile port that has no neighbour tile. It never sends and
// acknowledges every request, so a stray message cannot hang its sender.
module kuf_boundary_cell (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  lo_req,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`KUF_MSG_W-1:0] lo_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                  lo_ack,
    output wire                  li_req,
    output wire [`KUF_MSG_W-1:0] li_data,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                  li_ack
    /* verilator lint_on UNUSEDSIGNAL */
);

  reg ack_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_reg <= 1'b0;
    end else begin
      ack_reg <= lo_req;
    end
  end

  assign lo_ack  = ack_reg;
  assign li_req  = 1'b0;
  assign li_data = {`KUF_MSG_W{1'b0}};

endmodule
