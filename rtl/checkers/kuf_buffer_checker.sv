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

    input logic [1:0] phase_reg,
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

  // Slot schedule: loader on odd cycles, ingest in cycle 0 of the frame and
  // the write-back in cycle 2, which ingest may use while no write-back waits
  localparam logic [1:0] PHASE_INGEST = 2'd0;
  localparam logic [1:0] PHASE_RESERVED = 2'd2;

  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ingest_grant, loader_grant, wb_read, wb_write}
  ));

  a_phase_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 phase_reg == $past(phase_reg) + 2'd1);

  a_ingest_even :
  assert property (@(posedge clk) disable iff (!rst_n) ingest_grant |-> !phase_reg[0]);

  a_ingest_slot :
  assert property (@(posedge clk) disable iff (!rst_n) phase_reg == PHASE_INGEST |-> bw_ready);

  a_loader_odd :
  assert property (@(posedge clk) disable iff (!rst_n) br_ready == phase_reg[0]);

  a_write_back_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wb_read || wb_write) |-> phase_reg == PHASE_RESERVED);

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

  a_wb_taken_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !wb_open_reg |-> wb_ready);

  // Write-back bound: wb_done at most WB_BOUND cycles after the request is taken
  localparam logic [3:0] WB_BOUND = 4'd9;
  logic [3:0] wb_age_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) wb_age_reg <= '0;
    else if (wb_valid && wb_ready) wb_age_reg <= 4'd1;
    else if (wb_open_reg && wb_age_reg != 4'hf) wb_age_reg <= wb_age_reg + 4'd1;
  end

  a_write_back_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_open_reg && !wb_done |-> wb_age_reg < WB_BOUND);

  // The row is read once and written once, in that order
  logic wb_row_read_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) wb_row_read_reg <= 1'b0;
    else if (wb_read) wb_row_read_reg <= 1'b1;
    else if (wb_write) wb_row_read_reg <= 1'b0;
  end

  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) wb_write |-> wb_row_read_reg && wb_open_reg);

  a_read_once :
  assert property (@(posedge clk) disable iff (!rst_n) wb_read |-> !wb_row_read_reg && wb_open_reg);

  a_done_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) wb_done && !$past(
      wb_none && wb_valid && wb_ready
  ) |-> $past(
      wb_write
  ));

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
