// Syndrome buffer
//
// One single-port RAM shared on a fixed four-cycle schedule. Odd cycles
// belong to loader reads and cycle 0 of the frame to ingest writes. Cycle 2 is
// reserved for the commit write-back, a read-modify-write that reads in one
// reserved cycle and writes in the next, and goes to ingest while no
// write-back needs it.

`include "kuf_defs.vh"

module kuf_syndrome_buffer #(
    parameter MAX_DISTANCE = `KUF_MAX_DISTANCE,
    parameter MAX_WINDOW   = `KUF_MAX_WINDOW
) (
    input wire clk,
    input wire rst_n,

    input  wire                                        bw_valid,
    input  wire [`KUF_SIZE_BUF_ADDR_W(MAX_WINDOW)-1:0] bw_addr,
    input  wire [                 `KUF_BUF_DATA_W-1:0] bw_data,
    output wire                                        bw_ready,

    input  wire                                        br_valid,
    input  wire [`KUF_SIZE_BUF_ADDR_W(MAX_WINDOW)-1:0] br_addr,
    output wire                                        br_ready,
    output wire                                        br_rdata_valid,
    output wire [                 `KUF_BUF_DATA_W-1:0] br_rdata,

    input  wire                                          wb_valid,
    output wire                                          wb_ready,
    input  wire [                     `KUF_STREAM_W-1:0] wb_stream,
    input  wire [`KUF_SIZE_ROUND_SLOT_W(MAX_WINDOW)-1:0] wb_slot,
    input  wire [                      `KUF_BASIS_W-1:0] wb_basis,
    input  wire                                          wb_large,
    input  wire                                          wb_none,
    input  wire [     `KUF_SIZE_TILES(MAX_DISTANCE)-1:0] wb_toggle,

    output wire                     wb_done,
    output wire [`KUF_STREAM_W-1:0] wb_done_stream,
    output wire [ `KUF_BASIS_W-1:0] wb_done_basis
);

  // Sizes
  localparam SLOTS = `KUF_SIZE_SLOTS(MAX_DISTANCE);
  localparam TILES = `KUF_SIZE_TILES(MAX_DISTANCE);
  localparam BUF_ROWS = `KUF_SIZE_BUF_ROWS(MAX_WINDOW);
  localparam BUF_ADDR_W = `KUF_SIZE_BUF_ADDR_W(MAX_WINDOW);
  localparam SMALL_ROWS = `KUF_SIZE_SMALL_ROWS(MAX_DISTANCE);
  localparam SMALL_SLOTS = `KUF_SIZE_SMALL_SLOTS(MAX_DISTANCE);

  // Write-back states
  localparam WB_STATE_W = 3;
  localparam WB_IDLE = 3'd0;
  localparam WB_READ = 3'd1;
  localparam WB_CAPTURE = 3'd2;
  localparam WB_WRITE = 3'd3;
  localparam WB_DONE = 3'd4;

  localparam PHASE_W = 2;
  localparam [PHASE_W-1:0] PHASE_INGEST = 2'd0;
  localparam [PHASE_W-1:0] PHASE_RESERVED = 2'd2;

  reg  [        PHASE_W-1:0] phase_reg;
  reg                        loader_read_reg;
  reg  [     WB_STATE_W-1:0] wb_state_reg;
  reg  [     WB_STATE_W-1:0] wb_state_next;
  reg  [     BUF_ADDR_W-1:0] wb_addr_reg;
  reg  [`KUF_BUF_DATA_W-1:0] wb_row_reg;
  reg  [  `KUF_STREAM_W-1:0] wb_stream_reg;
  reg  [   `KUF_BASIS_W-1:0] wb_basis_reg;

  wire                       loader_slot;
  wire                       reserved_slot;
  wire                       wb_claim;
  wire                       ingest_grant;
  wire                       loader_grant;
  wire                       wb_accept;
  wire                       wb_read;
  wire                       wb_write;
  wire [     BUF_ADDR_W-1:0] wb_addr;
  reg  [`KUF_BUF_DATA_W-1:0] wb_mask;

  wire                       ram_ce;
  wire                       ram_we;
  wire [     BUF_ADDR_W-1:0] ram_addr;
  wire [`KUF_BUF_DATA_W-1:0] ram_wdata;
  wire [`KUF_BUF_DATA_W-1:0] ram_rdata;

  // Slot schedule
  assign loader_slot = phase_reg[0];
  assign reserved_slot = (phase_reg == PHASE_RESERVED);
  assign wb_claim = (wb_state_reg == WB_READ) || (wb_state_reg == WB_WRITE);
  assign bw_ready = rst_n && ((phase_reg == PHASE_INGEST) || (reserved_slot && !wb_claim));
  assign br_ready = rst_n && loader_slot;
  assign ingest_grant = bw_valid && bw_ready;
  assign loader_grant = br_valid && br_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= PHASE_INGEST;
      loader_read_reg <= 1'b0;
    end else begin
      phase_reg <= phase_reg + 1'b1;
      loader_read_reg <= loader_grant;
    end
  end

  assign br_rdata_valid = loader_read_reg;
  assign br_rdata = ram_rdata;

  // Write-back row and toggle mask
  assign wb_addr = wb_large ?
      {wb_slot, wb_basis == `KUF_BASIS_Z ? `KUF_LARGE_ROW_Z : `KUF_LARGE_ROW_X} :
      {wb_stream, wb_slot};

  integer row;
  integer slot;
  always @(*) begin
    wb_mask = {`KUF_BUF_DATA_W{1'b0}};
    if (wb_large) begin
      wb_mask[TILES-1:0] = wb_toggle;
    end else begin
      for (row = 0; row < SMALL_ROWS; row = row + 1) begin
        for (slot = 0; slot < SMALL_SLOTS; slot = slot + 1) begin
          if (wb_basis == `KUF_BASIS_Z) begin
            wb_mask[`KUF_SMALL_Z_LSB+row*`KUF_SMALL_SLOTS+slot] = wb_toggle[row*SLOTS+slot];
          end else begin
            wb_mask[`KUF_SMALL_X_LSB+row*`KUF_SMALL_SLOTS+slot] = wb_toggle[row*SLOTS+slot];
          end
        end
      end
    end
  end

  // Write-back sequence
  assign wb_ready  = rst_n && (wb_state_reg == WB_IDLE);
  assign wb_accept = wb_valid && wb_ready;
  assign wb_read   = (wb_state_reg == WB_READ) && reserved_slot;
  assign wb_write  = (wb_state_reg == WB_WRITE) && reserved_slot;

  always @(*) begin
    wb_state_next = wb_state_reg;
    case (wb_state_reg)
      WB_IDLE: begin
        if (wb_accept) begin
          wb_state_next = wb_none ? WB_DONE : WB_READ;
        end
      end
      WB_READ: begin
        if (reserved_slot) begin
          wb_state_next = WB_CAPTURE;
        end
      end
      WB_CAPTURE: begin
        wb_state_next = WB_WRITE;
      end
      WB_WRITE: begin
        if (reserved_slot) begin
          wb_state_next = WB_DONE;
        end
      end
      default: begin
        wb_state_next = WB_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_state_reg  <= WB_IDLE;
      wb_stream_reg <= {`KUF_STREAM_W{1'b0}};
      wb_basis_reg  <= `KUF_BASIS_X;
    end else begin
      wb_state_reg <= wb_state_next;
      if (wb_accept) begin
        wb_stream_reg <= wb_stream;
        wb_basis_reg  <= wb_basis;
      end
    end
  end

  // The toggle mask waits in the row register and the read row is folded into it.
  always @(posedge clk) begin
    if (wb_accept) begin
      wb_addr_reg <= wb_addr;
      wb_row_reg  <= wb_mask;
    end else if (wb_state_reg == WB_CAPTURE) begin
      wb_row_reg <= wb_row_reg ^ ram_rdata;
    end
  end

  assign wb_done = (wb_state_reg == WB_DONE);
  assign wb_done_stream = wb_stream_reg;
  assign wb_done_basis = wb_basis_reg;

  // RAM port
  assign ram_ce = ingest_grant || loader_grant || wb_read || wb_write;
  assign ram_we = ingest_grant || wb_write;
  assign ram_addr = ingest_grant ? bw_addr : loader_grant ? br_addr : wb_addr_reg;
  assign ram_wdata = ingest_grant ? bw_data : wb_row_reg;

  kuf_ram_sp #(
      .DEPTH(BUF_ROWS),
      .WIDTH(`KUF_BUF_DATA_W)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

endmodule
