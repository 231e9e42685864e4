`include "kuf_defs.vh"

// Latch-based clock gate; the PDK's integrated gate replaces the model in synthesis
module kuf_clock_gate (
    input  wire clk,
    input  wire enable,
    input  wire test_enable,
    output wire gclk
);

`ifdef KUF_ASAP7_CELLS

  ICGx1_ASAP7_75t_R u_icg (
      .GCLK(gclk),
      .ENA (enable),
      .SE  (test_enable),
      .CLK (clk)
  );

`else

  reg enable_latch;

  // Transparent while the clock is low, so the enable must settle before the rising edge
  /* verilator lint_off LATCH */
  /* verilator lint_off COMBDLY */
  always @(clk or enable or test_enable) begin
    if (!clk) begin
      enable_latch <= enable | test_enable;
    end
  end
  /* verilator lint_on COMBDLY */
  /* verilator lint_on LATCH */

  assign gclk = clk & enable_latch;

`endif

endmodule
