// Progress of one phase at rest: while the array is busy some tile measure
// falls at least once every STEP cycles, and a still array stays still and
// lets the completion root fall TAIL cycles later

module kuf_formal_budget #(
    parameter STEP  = 2,
    parameter START = 4,
    parameter TAIL  = 5
) (
    input wire        clk,
    input wire        rst_n,
    input wire        in_phase,
    input wire [15:0] rest,
    input wire        fell,
    input wire        still,
    input wire        root_active
);

  wire counting = rst_n && in_phase && rest >= START;

  reg still_past = 1'b0;
  reg [7:0] stall_reg = 8'd0;
  reg [7:0] still_reg = 8'd0;

  always @(posedge clk) begin
    still_past <= still;
    if (!counting || still || fell) begin
      stall_reg <= 8'd0;
    end else if (stall_reg != 8'hff) begin
      stall_reg <= stall_reg + 1'b1;
    end
    if (!counting || !still) begin
      still_reg <= 8'd0;
    end else if (still_reg != 8'hff) begin
      still_reg <= still_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (counting) begin
      a_step : assert (stall_reg < STEP);
      if (rest > START && still_past) a_stays_still : assert (still);
      if (still_reg >= TAIL) a_root_quiet : assert (!root_active);
    end
  end

endmodule
