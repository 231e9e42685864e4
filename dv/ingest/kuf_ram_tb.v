// RAM wrapper shapes used by the design, side by side for one testbench

module kuf_ram_tb (
    input  wire         clk,
    input  wire [  2:0] ce,
    input  wire         we,
    input  wire [ 12:0] addr,
    input  wire [288:0] wdata,
    output wire [255:0] rdata_buffer,
    output wire [ 31:0] rdata_list,
    output wire [288:0] rdata_masks
);

  kuf_ram_sp #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_buffer (
      .clk  (clk),
      .ce   (ce[0]),
      .we   (we),
      .addr (addr[7:0]),
      .wdata(wdata[255:0]),
      .rdata(rdata_buffer)
  );

  kuf_ram_sp #(
      .DEPTH(4896),
      .WIDTH(32)
  ) u_list (
      .clk  (clk),
      .ce   (ce[1]),
      .we   (we),
      .addr (addr),
      .wdata(wdata[31:0]),
      .rdata(rdata_list)
  );

  kuf_ram_sp #(
      .DEPTH(34),
      .WIDTH(289)
  ) u_masks (
      .clk  (clk),
      .ce   (ce[2]),
      .we   (we),
      .addr (addr[5:0]),
      .wdata(wdata),
      .rdata(rdata_masks)
  );

endmodule
