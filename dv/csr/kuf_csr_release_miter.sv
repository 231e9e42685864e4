// Register block against its release 1.2 copy, with LEAK never written

`include "kuf_defs.vh"

module kuf_csr_release_miter (
    input logic clk,
    input logic rst_n,

    input logic [  `KUF_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                          s_axil_awvalid,
    input logic [  `KUF_AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [`KUF_AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input logic                          s_axil_wvalid,
    input logic                          s_axil_bready,
    input logic [  `KUF_AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                          s_axil_arvalid,
    input logic                          s_axil_rready,

    input logic                                           epoch_open,
    input logic                                           packet_start,
    input logic [                       `KUF_EPOCH_W-1:0] epoch_sel,
    input logic [                        `KUF_EPOCHS-1:0] epoch_in_use,
    input logic [       `KUF_STREAMS*`KUF_LAYER_W-1:0] stagger_k,
    input logic                                           busy,
    input logic                                           drop_overflow,
    input logic                                           drop_framing,
    input logic                                           stat_window,
    input logic [                   `KUF_AXIL_DATA_W-1:0] stat_decode_cycles,
    input logic                                           stat_grow_step,
    input logic                                           stat_cluster,
    input logic [                     2*`KUF_STREAMS-1:0] observables,
    input logic [                   `KUF_AXIL_DATA_W-1:0] frame_rd_data
);

  localparam OUT_W = 119 + `KUF_AXIL_DATA_W;

  logic [OUT_W-1:0] release_out;
  logic [OUT_W-1:0] current_out;
  logic             current_fmt_leak;
  logic             current_pend_leak;
  logic             current_epoch_leak;

  // Both copies, their outputs gathered in port order
  kuf_csr_release u_release (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (release_out[0]),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (release_out[1]),
      .s_axil_bresp      (release_out[3:2]),
      .s_axil_bvalid     (release_out[4]),
      .s_axil_bready     (s_axil_bready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (release_out[5]),
      .s_axil_rdata      (release_out[OUT_W-1-:`KUF_AXIL_DATA_W]),
      .s_axil_rresp      (release_out[7:6]),
      .s_axil_rvalid     (release_out[8]),
      .s_axil_rready     (s_axil_rready),
      .irq               (release_out[9]),
      .fmt_distance      (release_out[14:10]),
      .fmt_erasure       (release_out[15]),
      .fmt_streams       (release_out[17:16]),
      .fmt_epoch         (release_out[19:18]),
      .pend_valid        (release_out[20]),
      .pend_format       (release_out[21]),
      .pend_distance     (release_out[26:22]),
      .pend_erasure      (release_out[27]),
      .pend_streams      (release_out[29:28]),
      .epoch_free        (release_out[30]),
      .epoch_next        (release_out[32:31]),
      .epoch_open        (epoch_open),
      .packet_start      (packet_start),
      .epoch_sel         (epoch_sel),
      .epoch_distance    (release_out[37:33]),
      .epoch_window      (release_out[43:38]),
      .epoch_basis       (release_out[45:44]),
      .epoch_codecap     (release_out[46]),
      .epoch_erasure     (release_out[47]),
      .epoch_logical     (release_out[48]),
      .epoch_corr        (release_out[49]),
      .epoch_weights     (release_out[73:50]),
      .epoch_in_use      (epoch_in_use),
      .newest_window     (release_out[79:74]),
      .round_period      (release_out[111:80]),
      .stagger_k         (stagger_k),
      .busy              (busy),
      .drop_overflow     (drop_overflow),
      .drop_framing      (drop_framing),
      .stat_window       (stat_window),
      .stat_decode_cycles(stat_decode_cycles),
      .stat_grow_step    (stat_grow_step),
      .stat_cluster      (stat_cluster),
      .observables       (observables),
      .frame_rd_stream   (release_out[113:112]),
      .frame_rd_pauli    (release_out[114]),
      .frame_rd_word     (release_out[118:115]),
      .frame_rd_data     (frame_rd_data)
  );

  kuf_csr u_current (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axil_awaddr     (s_axil_awaddr),
      .s_axil_awvalid    (s_axil_awvalid),
      .s_axil_awready    (current_out[0]),
      .s_axil_wdata      (s_axil_wdata),
      .s_axil_wstrb      (s_axil_wstrb),
      .s_axil_wvalid     (s_axil_wvalid),
      .s_axil_wready     (current_out[1]),
      .s_axil_bresp      (current_out[3:2]),
      .s_axil_bvalid     (current_out[4]),
      .s_axil_bready     (s_axil_bready),
      .s_axil_araddr     (s_axil_araddr),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (current_out[5]),
      .s_axil_rdata      (current_out[OUT_W-1-:`KUF_AXIL_DATA_W]),
      .s_axil_rresp      (current_out[7:6]),
      .s_axil_rvalid     (current_out[8]),
      .s_axil_rready     (s_axil_rready),
      .irq               (current_out[9]),
      .fmt_distance      (current_out[14:10]),
      .fmt_erasure       (current_out[15]),
      .fmt_leak          (current_fmt_leak),
      .fmt_streams       (current_out[17:16]),
      .fmt_epoch         (current_out[19:18]),
      .pend_valid        (current_out[20]),
      .pend_format       (current_out[21]),
      .pend_distance     (current_out[26:22]),
      .pend_erasure      (current_out[27]),
      .pend_leak         (current_pend_leak),
      .pend_streams      (current_out[29:28]),
      .epoch_free        (current_out[30]),
      .epoch_next        (current_out[32:31]),
      .epoch_open        (epoch_open),
      .packet_start      (packet_start),
      .epoch_sel         (epoch_sel),
      .epoch_distance    (current_out[37:33]),
      .epoch_window      (current_out[43:38]),
      .epoch_basis       (current_out[45:44]),
      .epoch_codecap     (current_out[46]),
      .epoch_erasure     (current_out[47]),
      .epoch_leak        (current_epoch_leak),
      .epoch_logical     (current_out[48]),
      .epoch_corr        (current_out[49]),
      .epoch_weights     (current_out[73:50]),
      .epoch_in_use      (epoch_in_use),
      .newest_window     (current_out[79:74]),
      .round_period      (current_out[111:80]),
      .stagger_k         (stagger_k),
      .busy              (busy),
      .drop_overflow     (drop_overflow),
      .drop_framing      (drop_framing),
      .stat_window       (stat_window),
      .stat_decode_cycles(stat_decode_cycles),
      .stat_grow_step    (stat_grow_step),
      .stat_cluster      (stat_cluster),
      .leak_round        (1'b0),
      .observables       (observables),
      .frame_rd_stream   (current_out[113:112]),
      .frame_rd_pauli    (current_out[114]),
      .frame_rd_word     (current_out[118:115]),
      .frame_rd_data     (frame_rd_data)
  );

  // Reset in the first cycle, since the two copies start from unrelated state
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // LEAK never written. The address and data registers are one entry each,
  // so the two held while both are full are the pair the block writes.
  logic aw_config;
  logic w_leak;
  always_ff @(posedge clk) begin
    if (s_axil_awvalid && current_out[0]) aw_config <= s_axil_awaddr == `KUF_REG_CONFIG;
    if (s_axil_wvalid && current_out[1]) begin
      w_leak <= s_axil_wstrb[`KUF_CFG_LEAK/8] && s_axil_wdata[`KUF_CFG_LEAK];
    end
  end

  always_comb begin
    if (rst_n && !current_out[0] && !current_out[1]) assume (!(aw_config && w_leak));
  end

  always_comb begin
    if (started) begin
      a_release_outputs : assert (current_out == release_out);
      a_leak_off : assert (!current_fmt_leak && !current_pend_leak && !current_epoch_leak);
    end
  end

endmodule
