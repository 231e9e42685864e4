// Syndrome buffer checker

`include "kuf_defs.vh"

module kuf_buffer_checker #(
    parameter MAX_DISTANCE = `KUF_MAX_DISTANCE,
    parameter MAX_WINDOW   = `KUF_MAX_WINDOW
) (
    input logic clk,
    input logic rst_n,

    input logic                                          bw_valid,
    input logic [  `KUF_SIZE_BUF_ADDR_W(MAX_WINDOW)-1:0] bw_addr,
    input logic [                   `KUF_BUF_DATA_W-1:0] bw_data,
    input logic                                          bw_ready,
    input logic                                          br_valid,
    input logic [  `KUF_SIZE_BUF_ADDR_W(MAX_WINDOW)-1:0] br_addr,
    input logic                                          br_ready,
    input logic                                          br_rdata_valid,
    input logic                                          wb_valid,
    input logic                                          wb_ready,
    input logic [                     `KUF_STREAM_W-1:0] wb_stream,
    input logic [`KUF_SIZE_ROUND_SLOT_W(MAX_WINDOW)-1:0] wb_slot,
    input logic [                      `KUF_BASIS_W-1:0] wb_basis,
    input logic                                          wb_large,
    input logic                                          wb_none,
    input logic [     `KUF_SIZE_TILES(MAX_DISTANCE)-1:0] wb_toggle,
    input logic                                          wb_done,

    input logic phase_reg,
    input logic ingest_grant,
    input logic loader_grant,
    input logic wb_read,
    input logic wb_write,
    input logic ram_ce,
    input logic ram_we
);

  // Handshakes hold
  a_bw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      bw_valid && !bw_ready |=> bw_valid && $stable(
      {bw_addr, bw_data}
  ));

  a_br_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      br_valid && !br_ready |=> br_valid && $stable(
      br_addr
  ));

  a_wb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_valid && !wb_ready |=> wb_valid &&
      $stable(
      {wb_stream, wb_slot, wb_basis, wb_large, wb_none, wb_toggle}
  ));

  // Slot schedule: one owner per cycle, ingest on even and loader on odd cycles
  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ingest_grant, loader_grant, wb_read, wb_write}
  ));

  a_ingest_even :
  assert property (@(posedge clk) disable iff (!rst_n) ingest_grant |-> !phase_reg);

  a_loader_odd :
  assert property (@(posedge clk) disable iff (!rst_n) loader_grant |-> phase_reg);

  a_write_back_idle_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wb_read || wb_write) |-> (phase_reg ? !br_valid : !bw_valid));

  a_ram_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_ce == (ingest_grant || loader_grant || wb_read || wb_write) &&
      ram_we == (ingest_grant || wb_write));

  a_read_data_timing :
  assert property (@(posedge clk) disable iff (!rst_n) loader_grant |=> br_rdata_valid);

  a_read_data_only :
  assert property (@(posedge clk) disable iff (!rst_n) br_rdata_valid |-> $past(loader_grant));

  // One completion per request
  logic wb_open_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) wb_open_reg <= 1'b0;
    else if (wb_valid && wb_ready) wb_open_reg <= 1'b1;
    else if (wb_done) wb_open_reg <= 1'b0;
  end

  a_wb_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) wb_done |-> wb_open_reg);

  a_wb_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) wb_open_reg |-> !wb_ready);

  // Nothing is ready in reset
  always_comb begin
    if (!rst_n) begin
      a_reset_ready : assert (!bw_ready && !br_ready && !wb_ready);
    end
  end

endmodule

bind kuf_syndrome_buffer kuf_buffer_checker #(
    .MAX_DISTANCE(MAX_DISTANCE),
    .MAX_WINDOW  (MAX_WINDOW)
) u_buffer_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .bw_valid      (bw_valid),
    .bw_addr       (bw_addr),
    .bw_data       (bw_data),
    .bw_ready      (bw_ready),
    .br_valid      (br_valid),
    .br_addr       (br_addr),
    .br_ready      (br_ready),
    .br_rdata_valid(br_rdata_valid),
    .wb_valid      (wb_valid),
    .wb_ready      (wb_ready),
    .wb_stream     (wb_stream),
    .wb_slot       (wb_slot),
    .wb_basis      (wb_basis),
    .wb_large      (wb_large),
    .wb_none       (wb_none),
    .wb_toggle     (wb_toggle),
    .wb_done       (wb_done),
    .phase_reg     (phase_reg),
    .ingest_grant  (ingest_grant),
    .loader_grant  (loader_grant),
    .wb_read       (wb_read),
    .wb_write      (wb_write),
    .ram_ce        (ram_ce),
    .ram_we        (ram_we)
);
