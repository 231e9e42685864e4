// Decode boundaries and window settings for the harness's own checks

`include "kuf_defs.vh"

/* verilator coverage_off */
module kuf_tb_probe (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            cmd_valid,
    input logic [          `KUF_CMD_W-1:0] cmd_code,
    input logic                            peel_done,
    input logic                            cfg_basis,
    input logic [`KUF_CLASS_WEIGHTS_W-1:0] cfg_weights
);

  import "DPI-C" function void kuf_tb_probe_sample(
    input bit rst_n,
    input bit load,
    input bit peel,
    input bit peel_done,
    input bit basis,
    input int weights
  );

  // Values before the edge, the same cycle the harness samples its ports in
  always @(posedge clk) begin
    kuf_tb_probe_sample(rst_n, cmd_valid && cmd_code == `KUF_CMD_LOAD,
                        cmd_valid && cmd_code == `KUF_CMD_PEEL, peel_done, cfg_basis,
                        {{(32 - `KUF_CLASS_WEIGHTS_W) {1'b0}}, cfg_weights});
  end

endmodule
/* verilator coverage_on */

bind kuf_top kuf_tb_probe u_tb_probe (
    .clk        (clk),
    .rst_n      (rst_n),
    .cmd_valid  (cmd_valid),
    .cmd_code   (cmd_code),
    .peel_done  (peel_done),
    .cfg_basis  (cfg_basis),
    .cfg_weights(cfg_weights)
);
