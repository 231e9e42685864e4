// Round timer and stagger offsets
//
// A single phase counter g counts rounds and wraps at half the window size of
// the newest epoch. The offset of a run's first round on stream s is
// k = (g - floor(s * W / 8)) mod (W/2) with W of that round's epoch, where a g
// that is not below W/2 counts as 0, so one conditional add does the modulo.

`include "kuf_defs.vh"

module kuf_wm_stagger (
    input  wire                        clk,
    input  wire                        rst_n,
    // ROUND_PERIOD holds PERIOD_W bits and the register block drives the rest as zero.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`KUF_AXIL_DATA_W-1:0] round_period,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [    `KUF_LAYER_W-1:0] newest_window,
    input  wire [   `KUF_STREAM_W-1:0] stream,
    input  wire [    `KUF_LAYER_W-1:0] window,
    output wire [    `KUF_LAYER_W-1:0] offset
);

  localparam PHASE_W = `KUF_LAYER_W - 1;
  localparam PERIOD_W = 16;

  reg  [    PERIOD_W-1:0] timer_reg;
  reg  [    PERIOD_W-1:0] last_reg;
  wire [    PERIOD_W-1:0] period;
  reg  [     PHASE_W-1:0] phase_reg;
  wire                    tick;
  wire [     PHASE_W-1:0] phase_step;

  wire [     PHASE_W-1:0] half;
  wire [     PHASE_W-1:0] phase;
  // The low three bits of s * W are the fraction that the floor drops.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`KUF_LAYER_W+1:0] stream_window;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     PHASE_W-1:0] lead;
  wire [       PHASE_W:0] difference;

  // Round timer
  // The last count of a round is registered to keep the decrement off the
  // counter loop, and a period of 0 acts as 1. In reset it takes the last
  // count of the reset period, because the register block's period only
  // reaches it one cycle later and a one-cycle reset would otherwise leave
  // the count of the old period for the first round.
  assign period = round_period[PERIOD_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      last_reg <= `KUF_PERIOD_RESET - 1'b1;
    end else begin
      last_reg <= (period > {{(PERIOD_W - 1) {1'b0}}, 1'b1}) ? period - 1'b1 : {PERIOD_W{1'b0}};
    end
  end

  assign tick = (timer_reg >= last_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      timer_reg <= {PERIOD_W{1'b0}};
    end else if (tick) begin
      timer_reg <= {PERIOD_W{1'b0}};
    end else begin
      timer_reg <= timer_reg + 1'b1;
    end
  end

  // Phase counter
  assign phase_step = phase_reg + 1'b1;

  // W is even, so g + 1 >= W/2 is 2 * (g + 1) >= W.
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= {PHASE_W{1'b0}};
    end else if (tick) begin
      if ({phase_step, 1'b0} >= newest_window) begin
        phase_reg <= {PHASE_W{1'b0}};
      end else begin
        phase_reg <= phase_step;
      end
    end
  end

  // Offset of the stream
  assign half = window[`KUF_LAYER_W-1:1];
  assign phase = (phase_reg < half) ? phase_reg : {PHASE_W{1'b0}};
  assign stream_window = (stream[0] ? {2'b00, window} : {(`KUF_LAYER_W + 2) {1'b0}}) +
                         (stream[1] ? {1'b0, window, 1'b0} : {(`KUF_LAYER_W + 2) {1'b0}});
  assign lead = stream_window[`KUF_LAYER_W+1:3];
  assign difference = {1'b0, phase} - {1'b0, lead};
  assign offset = difference[PHASE_W] ?
      {1'b0, difference[PHASE_W-1:0] + half} :
      {1'b0, difference[PHASE_W-1:0]};

endmodule
