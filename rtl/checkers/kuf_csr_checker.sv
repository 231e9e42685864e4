// Register block checker

`include "kuf_defs.vh"

module kuf_csr_checker (
    input logic clk,
    input logic rst_n,

    input logic [  `KUF_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                          s_axil_awvalid,
    input logic                          s_axil_awready,
    input logic [  `KUF_AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [`KUF_AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input logic                          s_axil_wvalid,
    input logic                          s_axil_wready,
    input logic                          s_axil_bvalid,
    input logic                          s_axil_bready,
    input logic [  `KUF_AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                          s_axil_arvalid,
    input logic                          s_axil_arready,
    input logic [  `KUF_AXIL_DATA_W-1:0] s_axil_rdata,
    input logic                          s_axil_rvalid,
    input logic                          s_axil_rready,
    input logic                          irq,
    input logic                          fmt_switch,
    input logic                          pend_valid,
    input logic                          epoch_free,
    input logic [      `KUF_EPOCH_W-1:0] fmt_epoch,

    input logic                          write_now,
    input logic                          bvalid_reg,
    input logic [`KUF_AXIL_DATA_W/8-1:0] w_strb_reg,
    input logic [  `KUF_ST_STICKY_W-1:0] sticky_reg,
    input logic [  `KUF_ST_STICKY_W-1:0] irq_mask_reg
);

  // Requests hold until taken (the master's duty)
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // Responses hold until taken
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid);

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));

  // One write in flight, and each write answered once
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_now |-> !bvalid_reg);

  a_response_follows :
  assert property (@(posedge clk) disable iff (!rst_n) write_now |=> s_axil_bvalid);

  // Unstrobed bytes are never written or cleared
  a_strobe_mask :
  assert property (@(posedge clk) disable iff (!rst_n) write_now && !w_strb_reg[0] |=> $stable(
      irq_mask_reg
  ));

  a_strobe_clear :
  assert property (@(posedge clk) disable iff (!rst_n) write_now && !w_strb_reg[0] |=> ($past(
      sticky_reg
  ) & ~sticky_reg) == '0);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready);

  // Epochs move only at a switch, and only with a pending set
  a_switch_pending :
  assert property (@(posedge clk) disable iff (!rst_n) fmt_switch |-> pend_valid && epoch_free);

  a_epoch_steps :
  assert property (@(posedge clk) disable iff (!rst_n) !fmt_switch |=> $stable(fmt_epoch));

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(sticky_reg & irq_mask_reg));

  // Nothing ready, valid or raised in reset
  always_comb begin
    if (!rst_n) begin
      a_reset_quiet :
      assert (!s_axil_awready && !s_axil_wready && !s_axil_arready &&
                              !s_axil_bvalid && !s_axil_rvalid && !irq);
    end
  end

endmodule

bind kuf_csr kuf_csr_checker u_csr_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .irq           (irq),
    .fmt_switch    (fmt_switch),
    .pend_valid    (pend_valid),
    .epoch_free    (epoch_free),
    .fmt_epoch     (fmt_epoch),
    .write_now     (write_now),
    .bvalid_reg    (bvalid_reg),
    .w_strb_reg    (w_strb_reg),
    .sticky_reg    (sticky_reg),
    .irq_mask_reg  (irq_mask_reg)
);
