// Synthesized netlist from unknown state through reset and a first register read

`timescale 1ns / 1ps

`include "kuf_defs.vh"

module kuf_xstart_tb;

  localparam RESET_CYCLES = 8;
  localparam IDLE_CYCLES = 200;
  localparam READ_TIMEOUT = 50;

  reg                              clk;
  reg                              rst_n;
  wire                             scan_en = 1'b0;

  reg  [          `KUF_AXIS_W-1:0] s_axis_tdata;
  reg                              s_axis_tvalid;
  wire                             s_axis_tready;
  reg                              s_axis_tlast;
  reg  [        `KUF_STREAM_W-1:0] s_axis_tid;
  reg  [      `KUF_IN_TUSER_W-1:0] s_axis_tuser;

  wire [          `KUF_AXIS_W-1:0] m_axis_tdata;
  wire                             m_axis_tvalid;
  reg                              m_axis_tready;
  wire                             m_axis_tlast;
  wire [        `KUF_STREAM_W-1:0] m_axis_tid;
  wire [     `KUF_OUT_TUSER_W-1:0] m_axis_tuser;

  reg  [     `KUF_AXIL_ADDR_W-1:0] s_axil_awaddr;
  reg                              s_axil_awvalid;
  wire                             s_axil_awready;
  reg  [     `KUF_AXIL_DATA_W-1:0] s_axil_wdata;
  reg  [ (`KUF_AXIL_DATA_W/8)-1:0] s_axil_wstrb;
  reg                              s_axil_wvalid;
  wire                             s_axil_wready;
  wire [                      1:0] s_axil_bresp;
  wire                             s_axil_bvalid;
  reg                              s_axil_bready;
  reg  [     `KUF_AXIL_ADDR_W-1:0] s_axil_araddr;
  reg                              s_axil_arvalid;
  wire                             s_axil_arready;
  wire [     `KUF_AXIL_DATA_W-1:0] s_axil_rdata;
  wire [                      1:0] s_axil_rresp;
  wire                             s_axil_rvalid;
  reg                              s_axil_rready;

  wire                             irq;

  kuf_top u_dut (.*);

  // Control outputs
  wire [12:0] control = {
    s_axis_tready,
    m_axis_tvalid,
    m_axis_tlast,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_bresp,
    s_axil_arready,
    s_axil_rvalid,
    s_axil_rresp,
    irq
  };
  wire [6:0] handshake = {
    s_axis_tready, m_axis_tvalid, s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready,
    s_axil_rvalid
  };

  integer errors = 0;
  integer cycle;
  integer wait_cycles;

  always #0.8695 clk = !clk;

  // Checked half a period after each rising edge, when outputs have settled
  task automatic check_known(input string when);
    if ($isunknown(control)) begin
      errors = errors + 1;
      $error("%s: control outputs not known: %b (tready, tvalid, tlast, awready, wready, bvalid, bresp, arready, rvalid, rresp, irq)",
             when, control);
    end
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    s_axis_tdata = '0;
    s_axis_tvalid = 1'b0;
    s_axis_tlast = 1'b0;
    s_axis_tid = '0;
    s_axis_tuser = '0;
    m_axis_tready = 1'b1;
    s_axil_awaddr = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b1;
    s_axil_araddr = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b1;

    // Start state
    // Registers without reset drive the data outputs, so a netlist that did
    // not start from unknown values shows here as fully known outputs.
    #0.1;
    if (!$isunknown({m_axis_tdata, s_axil_rdata, control})) begin
      errors = errors + 1;
      $error("outputs are all known before the first clock edge, so the run did not start from unknown state");
    end

    // Reset: outputs low from its second cycle
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle > 0) begin
        check_known($sformatf("reset cycle %0d", cycle));
        if (handshake !== '0 || irq !== 1'b0) begin
          errors = errors + 1;
          $error("reset cycle %0d: a ready, valid or irq output is high", cycle);
        end
      end
    end
    rst_n = 1'b1;

    // Idle after reset
    for (cycle = 0; cycle < IDLE_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_known($sformatf("cycle %0d after reset", cycle));
    end

    // First register read
    s_axil_araddr = `KUF_REG_ID;
    s_axil_arvalid = 1'b1;
    wait_cycles = 0;
    #0.1;
    while (s_axil_arready !== 1'b1 && wait_cycles < READ_TIMEOUT) begin
      @(negedge clk);
      #0.1;
      wait_cycles = wait_cycles + 1;
    end
    @(posedge clk);
    #0.1;
    s_axil_arvalid = 1'b0;
    do begin
      @(negedge clk);
      check_known("register read");
      wait_cycles = wait_cycles + 1;
    end while (s_axil_rvalid !== 1'b1 && wait_cycles < READ_TIMEOUT);
    if (wait_cycles >= READ_TIMEOUT) begin
      errors = errors + 1;
      $error("no read response within %0d cycles", READ_TIMEOUT);
    end else if (s_axil_rdata !== `KUF_ID_VALUE || s_axil_rresp !== 2'b00) begin
      errors = errors + 1;
      $error("ID read gave %h with response %b", s_axil_rdata, s_axil_rresp);
    end
    @(negedge clk);
    check_known("after the read");

    if (errors == 0) begin
      $display("kuf_xstart_tb: PASS");
    end else begin
      $display("kuf_xstart_tb: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
