// Clock of the formal harness: the free clock input toggles at every solver step

module kuf_formal_clock (
    input wire clk
);

  reg last_clk;

  always @($global_clock) begin
    last_clk <= clk;
  end

  always @* begin
    assume (clk != last_clk);
  end

endmodule
