`include "kuf_defs.vh"

// Position decode of the tile array, shared by a whole row or column of
// tiles. The port roles are off during reset and follow the configured
// distance one cycle after it changes, so they are settled by the time a
// LOAD issued with it reaches a tile through the command tree. The access target is split
// into a row select and a slot select that reach the tiles DEPTH cycles
// after the request, together with the access fields of the command tree.
module kuf_tile_decode #(
    parameter ROWS  = `KUF_ROWS,
    parameter SLOTS = `KUF_SLOTS,
    parameter DEPTH = 4
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [`KUF_DIST_W-1:0] cfg_distance,
    input  wire [`KUF_TILE_W-1:0] acc_tile,
    output wire [       ROWS-1:0] row_code,
    output wire [       ROWS-1:0] row_north,
    output wire [       ROWS-1:0] row_south,
    output wire [    2*SLOTS-1:0] column_code,
    output wire [    2*SLOTS-1:0] column_west,
    output wire [    2*SLOTS-1:0] column_east,
    output wire [       ROWS-1:0] acc_row,
    output wire [      SLOTS-1:0] acc_slot
);

  localparam TILE_W = `KUF_TILE_W;
  localparam COLUMNS = 2 * SLOTS;
  localparam SELECT_W = ROWS + SLOTS;

  // Roles per row and per plaquette column (index COLUMN - 1). They reset to
  // off, which every tile reads as outside the code with no edge on any port.
  reg [ROWS-1:0] row_code_reg;
  reg [ROWS-1:0] row_north_reg;
  reg [ROWS-1:0] row_south_reg;
  reg [COLUMNS-1:0] column_code_reg;
  reg [COLUMNS-1:0] column_west_reg;
  reg [COLUMNS-1:0] column_east_reg;

  wire [ROWS-1:0] row_hit;
  wire [ROWS-1:0] slot_row;
  wire [TILE_W-1:0] slot_tile;
  reg [TILE_W-1:0] row_first;
  wire [SLOTS-1:0] slot_hit;

  genvar row;
  genvar column;
  genvar slot;

  // Row 0 compares against zero, which lint reports as constant
  /* verilator lint_off UNSIGNED */
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      localparam [`KUF_DIST_W:0] ROW = row;
      localparam integer FIRST_VALUE = row * SLOTS;
      localparam integer NEXT_VALUE = (row + 1) * SLOTS;
      localparam [TILE_W:0] FIRST = FIRST_VALUE[TILE_W:0];
      localparam [TILE_W:0] NEXT = NEXT_VALUE[TILE_W:0];

      always @(posedge clk) begin
        if (!rst_n) begin
          row_code_reg[row]  <= 1'b0;
          row_north_reg[row] <= 1'b0;
          row_south_reg[row] <= 1'b0;
        end else begin
          row_code_reg[row]  <= ROW <= {1'b0, cfg_distance};
          row_north_reg[row] <= (row >= 1) && (ROW <= {1'b0, cfg_distance});
          row_south_reg[row] <= ROW + 1'b1 <= {1'b0, cfg_distance};
        end
      end

      // Access row: the target tile number lies in [row * SLOTS, (row + 1) * SLOTS)
      assign row_hit[row] = ({1'b0, acc_tile} >= FIRST) && ({1'b0, acc_tile} < NEXT);
    end
    /* verilator lint_on UNSIGNED */

    for (column = 1; column <= COLUMNS; column = column + 1) begin : g_column
      localparam [`KUF_DIST_W:0] COLUMN = column;

      always @(posedge clk) begin
        if (!rst_n) begin
          column_code_reg[column-1] <= 1'b0;
          column_west_reg[column-1] <= 1'b0;
          column_east_reg[column-1] <= 1'b0;
        end else begin
          column_code_reg[column-1] <= COLUMN + 1'b1 <= {1'b0, cfg_distance};
          column_west_reg[column-1] <= column >= 2;
          column_east_reg[column-1] <= COLUMN + 6'd2 <= {1'b0, cfg_distance};
        end
      end
    end

    // Access slot: the tile number less the first tile of its row
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam [TILE_W-1:0] SLOT = slot;

      assign slot_hit[slot] = slot_tile - row_first == SLOT;
    end
  endgenerate

  integer index;

  always @* begin
    row_first = {TILE_W{1'b0}};
    for (index = 0; index < ROWS; index = index + 1) begin
      row_first = row_first | ({TILE_W{slot_row[index]}} & index[TILE_W-1:0] * SLOTS[TILE_W-1:0]);
    end
  end

  assign row_code = row_code_reg;
  assign row_north = row_north_reg;
  assign row_south = row_south_reg;
  assign column_code = column_code_reg;
  assign column_west = column_west_reg;
  assign column_east = column_east_reg;

  // With two or more stages the row is registered before the slot is worked
  // out, and the selects then wait out the rest of the command tree depth.
  localparam STAGES = (DEPTH > 1) ? DEPTH - 1 : 1;

  reg [STAGES*SELECT_W-1:0] select_reg;

  genvar stage;
  generate
    if (DEPTH == 1) begin : g_one
      assign slot_row  = row_hit;
      assign slot_tile = acc_tile;
    end else begin : g_many
      reg [  ROWS-1:0] row_hit_reg;
      reg [TILE_W-1:0] tile_reg;

      always @(posedge clk) begin
        row_hit_reg <= row_hit;
        tile_reg <= acc_tile;
      end

      assign slot_row  = row_hit_reg;
      assign slot_tile = tile_reg;
    end

    always @(posedge clk) begin
      select_reg[0+:SELECT_W] <= {slot_hit, slot_row};
    end

    for (stage = 1; stage < STAGES; stage = stage + 1) begin : g_delay
      always @(posedge clk) begin
        select_reg[stage*SELECT_W+:SELECT_W] <= select_reg[(stage-1)*SELECT_W+:SELECT_W];
      end
    end
  endgenerate

  assign acc_row  = select_reg[(STAGES-1)*SELECT_W+:ROWS];
  assign acc_slot = select_reg[(STAGES-1)*SELECT_W+ROWS+:SLOTS];

endmodule
