// Window loader
//
// We read a window's rows from the syndrome buffer in layer order and turn
// each round into one load beat: the detection events and the time-erasure
// bits in tile order, and the erasure image of the basis in array data
// positions. A small code needs one row per layer. A large code needs its
// basis row, then the flag row when erasure or LEAK is on, then row 3 with the
// measure-qubit flags when LEAK is on. Beats leave two cycles after the last
// row arrives. For the Z basis of a correlated window we also read the X
// window's mask row of each layer from the commit unit, with the layer's last
// buffer row, and OR it into the erasure flags before the rotation once its
// boundary pairs are widened.

`include "kuf_defs.vh"

module kuf_wm_loader #(
    parameter MAX_DISTANCE = `KUF_MAX_DISTANCE,
    parameter MAX_WINDOW   = `KUF_MAX_WINDOW
) (
    input wire clk,
    input wire rst_n,

    input wire                                          start,
    input wire [                     `KUF_STREAM_W-1:0] stream,
    input wire [`KUF_SIZE_ROUND_SLOT_W(MAX_WINDOW)-1:0] first_slot,
    input wire [                      `KUF_LAYER_W-1:0] layers,
    input wire [                       `KUF_DIST_W-1:0] distance,
    input wire [                      `KUF_BASIS_W-1:0] basis,
    input wire                                          erasure,
    input wire                                          leak,
    input wire                                          codecap,
    input wire                                          final_window,
    input wire                                          marks,

    output wire                                        br_valid,
    output wire [`KUF_SIZE_BUF_ADDR_W(MAX_WINDOW)-1:0] br_addr,
    input  wire                                        br_ready,
    input  wire                                        br_rdata_valid,
    input  wire [                 `KUF_BUF_DATA_W-1:0] br_rdata,

    output wire                                         mark_rd_valid,
    output wire [                     `KUF_LAYER_W-1:0] mark_rd_layer,
    output wire                                         mark_rd_last,
    input  wire [`KUF_SIZE_DATA_BITS(MAX_DISTANCE)-1:0] mark_rd_data,

    output wire                                         load_valid,
    output wire [                     `KUF_LAYER_W-1:0] load_layer,
    output wire [    `KUF_SIZE_TILES(MAX_DISTANCE)-1:0] load_defect,
    output wire [`KUF_SIZE_DATA_BITS(MAX_DISTANCE)-1:0] load_erasure,
    output wire [    `KUF_SIZE_TILES(MAX_DISTANCE)-1:0] load_time_erasure,
    output wire                                         load_last
);

  localparam SLOTS = `KUF_SIZE_SLOTS(MAX_DISTANCE);
  localparam TILES = `KUF_SIZE_TILES(MAX_DISTANCE);
  localparam DATA_COLS = `KUF_SIZE_DATA_COLS(MAX_DISTANCE);
  localparam DATA_BITS = `KUF_SIZE_DATA_BITS(MAX_DISTANCE);
  localparam SLOT_W = `KUF_SIZE_ROUND_SLOT_W(MAX_WINDOW);
  localparam LAYER_W = `KUF_LAYER_W;
  localparam LARGE_BUILD = (MAX_DISTANCE > `KUF_SMALL_DIST_MAX);
  localparam SMALL_ROWS = `KUF_SIZE_SMALL_ROWS(MAX_DISTANCE);
  localparam SMALL_SLOTS = `KUF_SIZE_SMALL_SLOTS(MAX_DISTANCE);
  localparam SMALL_DATA = `KUF_SIZE_SMALL_DATA(MAX_DISTANCE);
  localparam SPILL_LSB = TILES;
  localparam SPILL = (DATA_BITS > `KUF_BUF_DATA_W);
  localparam SPILL_W = SPILL ? DATA_BITS - `KUF_BUF_DATA_W : 1;
  localparam ROW_DATA_W = SPILL ? `KUF_BUF_DATA_W : DATA_BITS;
  localparam MZ_HEAD = (TILES < `KUF_LARGE_MZ_SPLIT) ? TILES : `KUF_LARGE_MZ_SPLIT;

  // Rows of a large-code layer, in read order
  localparam ROW_W = 2;
  localparam ROW_BASIS = 2'd0;
  localparam ROW_ERASURE = 2'd1;
  localparam ROW_MEASURE = 2'd2;

  // Request side
  reg                         req_active_reg;
  reg     [      LAYER_W-1:0] req_layer_reg;
  reg     [       SLOT_W-1:0] req_slot_reg;
  reg     [        ROW_W-1:0] req_row_reg;
  reg     [`KUF_STREAM_W-1:0] stream_reg;
  reg     [      LAYER_W-1:0] layers_reg;
  reg     [  `KUF_DIST_W-1:0] distance_reg;
  reg                         basis_z_reg;
  reg                         flags_reg;
  reg                         leak_reg;
  reg                         time_on_reg;
  reg                         final_reg;
  reg                         marks_on_reg;
  reg                         large_reg;
  wire                        request_taken;
  wire                        row_last;
  wire    [              1:0] large_row;
  wire    [    DATA_BITS-1:0] basis_spill;

  // Response side
  reg     [        ROW_W-1:0] tag_row_reg;
  reg                         tag_last_reg;
  reg     [      LAYER_W-1:0] tag_layer_reg;
  reg     [        TILES-1:0] defect_hold_reg;
  reg     [    DATA_BITS-1:0] physical_hold_reg;
  reg                         hold_valid_reg;
  reg     [      LAYER_W-1:0] hold_layer_reg;
  reg     [        TILES-1:0] small_defect;
  reg     [        TILES-1:0] small_time;
  reg     [        TILES-1:0] row_time;
  reg     [        TILES-1:0] time_hold_reg;
  wire                        time_layer;
  reg     [    DATA_BITS-1:0] small_physical;
  wire    [    DATA_BITS-1:0] erasure_row;
  reg     [    DATA_BITS-1:0] row_flags;
  reg     [    DATA_BITS-1:0] layer_marks;
  wire    [    DATA_BITS-1:0] mark_flags;
  reg                         pair_mark;

  // Beat
  reg                         beat_valid_reg;
  reg     [      LAYER_W-1:0] beat_layer_reg;
  reg     [        TILES-1:0] beat_defect_reg;
  reg     [    DATA_BITS-1:0] beat_erasure_reg;
  reg     [        TILES-1:0] beat_time_reg;
  reg     [    DATA_BITS-1:0] image;

  integer                     r;
  integer                     m;
  integer                     a;
  integer                     b;
  integer                     d;
  integer                     i;
  integer                     j;
  integer                     t;

  // Request sequence
  assign request_taken = req_active_reg && br_ready;
  assign row_last = !large_reg ||
                    (leak_reg ? (req_row_reg == ROW_MEASURE) :
                                (!flags_reg || (req_row_reg == ROW_ERASURE)));

  always @(posedge clk) begin
    if (!rst_n) begin
      req_active_reg <= 1'b0;
      marks_on_reg   <= 1'b0;
    end else if (start) begin
      req_active_reg <= 1'b1;
      marks_on_reg   <= marks;
    end else if (request_taken && row_last && req_layer_reg == layers_reg - 1'b1) begin
      req_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      stream_reg <= stream;
      layers_reg <= layers;
      distance_reg <= distance;
      basis_z_reg <= (basis == `KUF_BASIS_Z);
      flags_reg <= erasure || leak;
      leak_reg <= leak;
      time_on_reg <= leak && !codecap;
      final_reg <= final_window;
      large_reg <= LARGE_BUILD && (distance > `KUF_SMALL_DIST_MAX);
      req_layer_reg <= {LAYER_W{1'b0}};
      req_slot_reg <= first_slot;
      req_row_reg <= ROW_BASIS;
    end else if (request_taken) begin
      if (row_last) begin
        req_layer_reg <= req_layer_reg + 1'b1;
        req_slot_reg  <= req_slot_reg + 1'b1;
        req_row_reg   <= ROW_BASIS;
      end else begin
        req_row_reg <= req_row_reg + 1'b1;
      end
    end
  end

  assign large_row = (req_row_reg == ROW_MEASURE) ? `KUF_LARGE_ROW_M :
                     (req_row_reg == ROW_ERASURE) ? `KUF_LARGE_ROW_E0 :
                     basis_z_reg ? `KUF_LARGE_ROW_Z : `KUF_LARGE_ROW_X;
  assign br_valid = req_active_reg;
  assign br_addr = large_reg ? {req_slot_reg, large_row} : {stream_reg, req_slot_reg};

  // Mark read with the last buffer row of each layer, answered with that row
  assign mark_rd_valid = request_taken && row_last && marks_on_reg;
  assign mark_rd_layer = req_layer_reg;
  assign mark_rd_last = mark_rd_valid && (req_layer_reg == layers_reg - 1'b1);

  // Response tag
  always @(posedge clk) begin
    if (request_taken) begin
      tag_row_reg   <= req_row_reg;
      tag_last_reg  <= row_last;
      tag_layer_reg <= req_layer_reg;
    end
  end

  // Small row: events and measure-qubit flags at 4r + m go to tile 8r + m,
  // erasures from stride 9 to stride 17
  always @(*) begin
    small_defect = {TILES{1'b0}};
    small_time   = {TILES{1'b0}};
    for (r = 0; r < SMALL_ROWS; r = r + 1) begin
      for (m = 0; m < SMALL_SLOTS; m = m + 1) begin
        small_defect[r*SLOTS+m] = basis_z_reg ?
            br_rdata[`KUF_SMALL_Z_LSB+r*`KUF_SMALL_SLOTS+m] :
            br_rdata[`KUF_SMALL_X_LSB+r*`KUF_SMALL_SLOTS+m];
        small_time[r*SLOTS+m] = basis_z_reg ?
            br_rdata[`KUF_SMALL_MZ_LSB+r*`KUF_SMALL_SLOTS+m] :
            br_rdata[`KUF_SMALL_MX_LSB+r*`KUF_SMALL_SLOTS+m];
      end
    end
    small_physical = {DATA_BITS{1'b0}};
    for (a = 0; a < SMALL_DATA; a = a + 1) begin
      for (b = 0; b < SMALL_DATA; b = b + 1) begin
        small_physical[a*DATA_COLS+b] = flags_reg && br_rdata[`KUF_SMALL_E_LSB+a*`KUF_SMALL_DATA+b];
      end
    end
  end

  // Flags past the row width come from the spill field of the basis row
  generate
    if (SPILL) begin : g_spill
      assign basis_spill = {
        flags_reg ? br_rdata[SPILL_LSB+:SPILL_W] : {SPILL_W{1'b0}}, {`KUF_BUF_DATA_W{1'b0}}
      };
      assign erasure_row = {physical_hold_reg[DATA_BITS-1:ROW_DATA_W], br_rdata[ROW_DATA_W-1:0]};
    end else begin : g_no_spill
      assign basis_spill = {DATA_BITS{1'b0}};
      assign erasure_row = br_rdata[ROW_DATA_W-1:0];
    end
  endgenerate

  always @(*) begin
    if (!large_reg) begin
      row_flags = small_physical;
    end else if (tag_row_reg == ROW_BASIS) begin
      row_flags = basis_spill;
    end else if (tag_row_reg == ROW_ERASURE) begin
      row_flags = erasure_row;
    end else begin
      row_flags = physical_hold_reg;
    end
  end

  // Measure-qubit flags of a large code are in tile order already. X sits in
  // row 3, and Z in row 3 up to the split and above the spill of the Z row
  // past it, so the Z tail arrives first, with the basis row. An X layer
  // takes the same bits of its own row there, and row 3 overwrites them.
  always @(*) begin
    row_time = time_hold_reg;
    if (!large_reg) begin
      row_time = small_time;
    end else if (tag_row_reg == ROW_BASIS) begin
      row_time = {TILES{1'b0}};
      for (t = MZ_HEAD; t < TILES; t = t + 1) begin
        row_time[t] = br_rdata[`KUF_LARGE_MZ_TAIL_LSB+t-`KUF_LARGE_MZ_SPLIT];
      end
    end else if (tag_row_reg == ROW_MEASURE) begin
      for (t = 0; t < TILES; t = t + 1) begin
        if (!basis_z_reg) begin
          row_time[t] = br_rdata[`KUF_LARGE_MX_LSB+t];
        end else if (t < MZ_HEAD) begin
          row_time[t] = br_rdata[`KUF_LARGE_MZ_LSB+t];
        end
      end
    end
  end

  // Marks come in physical order r * d + c of the window's own distance. We
  // move them to the array data stride and widen the boundary pairs, left
  // {(i - 1, 0), (i, 0)} for odd i up to d - 2 and right {(i - 1, d - 1),
  // (i, d - 1)} for even i from 2.
  always @(*) begin
    layer_marks = {DATA_BITS{1'b0}};
    pair_mark = 1'b0;
    for (d = `KUF_DIST_MIN; d <= MAX_DISTANCE; d = d + 2) begin
      if (distance_reg == d[`KUF_DIST_W-1:0]) begin
        for (i = 0; i < d; i = i + 1) begin
          for (j = 0; j < d; j = j + 1) begin
            layer_marks[i*DATA_COLS+j] = mark_rd_data[i*d+j];
          end
        end
        for (i = 1; i <= d - 2; i = i + 2) begin
          pair_mark = mark_rd_data[(i-1)*d] || mark_rd_data[i*d];
          layer_marks[(i-1)*DATA_COLS] = pair_mark;
          layer_marks[i*DATA_COLS] = pair_mark;
        end
        for (i = 2; i <= d - 1; i = i + 2) begin
          pair_mark = mark_rd_data[(i-1)*d+d-1] || mark_rd_data[i*d+d-1];
          layer_marks[(i-1)*DATA_COLS+d-1] = pair_mark;
          layer_marks[i*DATA_COLS+d-1] = pair_mark;
        end
      end
    end
  end

  assign mark_flags = (marks_on_reg && tag_last_reg) ? layer_marks : {DATA_BITS{1'b0}};

  // Row capture
  always @(posedge clk) begin
    if (br_rdata_valid) begin
      if (!large_reg) begin
        defect_hold_reg <= small_defect;
      end else if (tag_row_reg == ROW_BASIS) begin
        defect_hold_reg <= br_rdata[TILES-1:0];
      end
      physical_hold_reg <= row_flags | mark_flags;
      time_hold_reg <= row_time;
      hold_layer_reg <= tag_layer_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
    end else begin
      hold_valid_reg <= br_rdata_valid && tag_last_reg;
    end
  end

  // Erasure image of the basis: Z puts physical (r, c) at array (d - 1 - c, r)
  always @(*) begin
    image = physical_hold_reg;
    if (basis_z_reg) begin
      image = {DATA_BITS{1'b0}};
      for (d = `KUF_DIST_MIN; d <= MAX_DISTANCE; d = d + 2) begin
        if (distance_reg == d[`KUF_DIST_W-1:0]) begin
          for (a = 0; a < d; a = a + 1) begin
            for (b = 0; b < d; b = b + 1) begin
              image[a*DATA_COLS+b] = physical_hold_reg[b*DATA_COLS+(d-1-a)];
            end
          end
        end
      end
    end
  end

  // No time erasure without LEAK, in code-capacity mode, or on the newest
  // layer of a final window, which has no up edge
  assign time_layer = time_on_reg && !(final_reg && hold_layer_reg == layers_reg - 1'b1);

  // Beat
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= hold_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (hold_valid_reg) begin
      beat_layer_reg   <= hold_layer_reg;
      beat_defect_reg  <= defect_hold_reg;
      beat_erasure_reg <= image;
      beat_time_reg    <= time_layer ? time_hold_reg : {TILES{1'b0}};
    end
  end

  assign load_valid = beat_valid_reg;
  assign load_layer = beat_layer_reg;
  assign load_defect = beat_defect_reg;
  assign load_erasure = beat_erasure_reg;
  assign load_time_erasure = beat_time_reg;
  assign load_last = beat_valid_reg && (beat_layer_reg == layers_reg - 1'b1);

endmodule
