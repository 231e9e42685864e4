// Single-port RAM wrapper
//
// A read returns the addressed word on rdata one cycle after ce with we low,
// and rdata then holds until the next read. Writes leave rdata alone. With
// KUF_ASAP7_MACROS defined, arrays over 4,096 bits are tiled from the ASAP7
// fakeram macros and a hold register keeps rdata stable between reads, because
// the macro output is only defined in the cycle after a read.

module kuf_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 256
) (
    input  wire                     clk,
    input  wire                     ce,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

`ifdef KUF_ASAP7_MACROS
  localparam USE_MACRO = (DEPTH * WIDTH > 4096);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (!USE_MACRO) begin : g_model

      // Simulation model and small arrays
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;
      wire [WIDTH-1:0] read_word;

      always @(posedge clk) begin
        if (ce && we) begin
          mem[addr] <= wdata;
        end
      end

      // A depth that is not a power of two leaves addresses past the end.
      // Reads there return zero, so that simulation and the netlist agree.
      if (DEPTH == (1 << $clog2(DEPTH))) begin : g_full_read
        assign read_word = mem[addr];
      end else begin : g_part_read
        localparam ADDR_W = $clog2(DEPTH);
        localparam integer LAST = DEPTH - 1;
        localparam [ADDR_W-1:0] LAST_ADDR = LAST[ADDR_W-1:0];
        assign read_word = (addr <= LAST_ADDR) ? mem[addr] : {WIDTH{1'b0}};
      end

      always @(posedge clk) begin
        if (ce && !we) begin
          rdata_reg <= read_word;
        end
      end

      assign rdata = rdata_reg;

    end else begin : g_macro

      // Macro shape
      localparam ADDR_W = $clog2(DEPTH);
      localparam MACRO_KIND = (DEPTH <= 64) ? 0 : (DEPTH <= 256) ? 1 : 2;
      localparam MACRO_DEPTH = (MACRO_KIND == 0) ? 64 : (MACRO_KIND == 1) ? 256 : 2048;
      localparam MACRO_WIDTH = (MACRO_KIND == 2) ? 39 : 256;
      localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
      localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
      localparam PAD_W = COLUMNS * MACRO_WIDTH;

      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [BANK_W-1:0] bank_sel;
      wire [PAD_W-1:0] wdata_pad;
      wire [BANKS*PAD_W-1:0] bank_rdata;

      reg [BANK_W-1:0] read_bank_reg;
      reg read_last_reg;
      reg [WIDTH-1:0] hold_reg;
      wire [PAD_W-1:0] read_word;

      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      if (BANKS > 1) begin : g_bank_sel
        assign bank_sel = addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_one_bank
        assign bank_sel = {BANK_W{1'b0}};
      end
      assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};

      genvar bank;
      genvar column;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        wire bank_ce;
        assign bank_ce = ce && (bank_sel == bank);
        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          if (MACRO_KIND == 0) begin : g_64x256
            fakeram7_64x256 u_ram (
                .clk    (clk),
                .ce_in  (bank_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_rdata[bank*PAD_W+column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else if (MACRO_KIND == 1) begin : g_256x256
            fakeram7_256x256 u_ram (
                .clk    (clk),
                .ce_in  (bank_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_rdata[bank*PAD_W+column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_2048x39
            fakeram7_2048x39 u_ram (
                .clk    (clk),
                .ce_in  (bank_ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_rdata[bank*PAD_W+column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      // Read bank and hold
      always @(posedge clk) begin
        read_last_reg <= ce && !we;
        if (ce && !we) begin
          read_bank_reg <= bank_sel;
        end
        if (read_last_reg) begin
          hold_reg <= read_word[WIDTH-1:0];
        end
      end

      // A bank count that is not a power of two leaves bank numbers with no
      // macro. They read as zero rather than past the end of bank_rdata.
      if (BANKS > 1) begin : g_bank_read
        localparam BANK_SLOTS = 1 << BANK_W;
        wire [BANK_SLOTS*PAD_W-1:0] slot_rdata;
        if (BANK_SLOTS > BANKS) begin : g_bank_pad
          assign slot_rdata = {{((BANK_SLOTS - BANKS) * PAD_W) {1'b0}}, bank_rdata};
        end else begin : g_bank_full
          assign slot_rdata = bank_rdata;
        end
        assign read_word = slot_rdata[read_bank_reg*PAD_W+:PAD_W];
      end else begin : g_one_read
        assign read_word = bank_rdata;
      end
      assign rdata = read_last_reg ? read_word[WIDTH-1:0] : hold_reg;

    end
  endgenerate

endmodule
