// Commit unit
//
// We take one window at a time from the descriptor FIFO, fold the peeling
// engine's kept spatial edges into per-layer masks held in a RAM
// (read-modify-write, one edge every two cycles), and collect the commit-line
// time edges as a tile-order toggle mask for the buffer write-back. After the
// end beat we read the commit layers back in round order and offer one record
// per round, whose mask stays on the RAM output until the output takes it. A
// correlated X window keeps its rows until the loader has read them as marks,
// and those reads take the RAM port ahead of the records.

`include "kuf_defs.vh"

module kuf_commit #(
    parameter MAX_DISTANCE = `KUF_MAX_DISTANCE,
    parameter MAX_WINDOW   = `KUF_MAX_WINDOW
) (
    input wire clk,
    input wire rst_n,

    input  wire                     desc_valid,
    output wire                     desc_ready,
    input  wire [`KUF_STREAM_W-1:0] desc_stream,
    input  wire [ `KUF_BASIS_W-1:0] desc_basis,
    input  wire                     desc_last_basis,
    input  wire [   `KUF_SEQ_W-1:0] desc_first_seq,
    input  wire [ `KUF_LAYER_W-1:0] desc_layers,
    input  wire [ `KUF_LAYER_W-1:0] desc_commit_layers,
    input  wire                     desc_final,
    input  wire                     desc_first_of_run,
    input  wire [  `KUF_DIST_W-1:0] desc_distance,
    input  wire                     desc_logical,
    input  wire                     desc_corr,

    input  wire                          edge_valid,
    output wire                          edge_ready,
    input  wire                          edge_end,
    input  wire [      `KUF_LAYER_W-1:0] edge_layer,
    input  wire [       `KUF_TILE_W-1:0] edge_tile,
    input  wire [$clog2(`KUF_PORTS)-1:0] edge_port,

    output wire                                          wb_valid,
    input  wire                                          wb_ready,
    output wire [                     `KUF_STREAM_W-1:0] wb_stream,
    output wire [`KUF_SIZE_ROUND_SLOT_W(MAX_WINDOW)-1:0] wb_slot,
    output wire [                      `KUF_BASIS_W-1:0] wb_basis,
    output wire                                          wb_large,
    output wire                                          wb_none,
    output wire [     `KUF_SIZE_TILES(MAX_DISTANCE)-1:0] wb_toggle,

    output wire                                         rec_valid,
    input  wire                                         rec_ready,
    output wire [                    `KUF_STREAM_W-1:0] rec_stream,
    output wire                                         rec_basis,
    output wire                                         rec_last_basis,
    output wire [                       `KUF_SEQ_W-1:0] rec_seq,
    output wire                                         rec_logical,
    output wire [                      `KUF_DIST_W-1:0] rec_distance,
    output wire [`KUF_SIZE_DATA_BITS(MAX_DISTANCE)-1:0] rec_mask,
    output wire                                         rec_flip,
    output wire                                         rec_obs,

    input  wire                                         mark_rd_valid,
    input  wire [                     `KUF_LAYER_W-1:0] mark_rd_layer,
    input  wire                                         mark_rd_last,
    output wire [`KUF_SIZE_DATA_BITS(MAX_DISTANCE)-1:0] mark_rd_data,
    output wire                                         marks_ready,

    input  wire [                      `KUF_STREAM_W-1:0] frame_rd_stream,
    input  wire                                           frame_rd_pauli,
    input  wire [`KUF_FSEL_WORD_MSB-`KUF_FSEL_WORD_LSB:0] frame_rd_word,
    output wire [                   `KUF_AXIL_DATA_W-1:0] frame_rd_data,

    output wire [2*`KUF_STREAMS-1:0] observables,
    output wire                      busy
);

  localparam STREAMS = `KUF_STREAMS;
  localparam SLOTS = `KUF_SIZE_SLOTS(MAX_DISTANCE);
  localparam TILES = `KUF_SIZE_TILES(MAX_DISTANCE);
  localparam LAYERS = `KUF_SIZE_LAYERS(MAX_WINDOW);
  localparam DATA_BITS = `KUF_SIZE_DATA_BITS(MAX_DISTANCE);
  localparam SMALL_BITS = (DATA_BITS < `KUF_SMALL_DATA_BITS) ? DATA_BITS : `KUF_SMALL_DATA_BITS;
  localparam LARGE_BUILD = (MAX_DISTANCE > `KUF_SMALL_DIST_MAX);
  localparam LAYER_W = `KUF_LAYER_W;
  localparam SEQ_W = `KUF_SEQ_W;
  localparam STREAM_W = `KUF_STREAM_W;
  localparam DIST_W = `KUF_DIST_W;
  localparam TILE_W = `KUF_TILE_W;
  localparam TILE_SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam ROW_W = $clog2(`KUF_SIZE_ROWS(MAX_DISTANCE));
  localparam SLOTS_POW2 = (SLOTS > 1) && ((1 << $clog2(SLOTS)) == SLOTS);
  localparam TILE_CODES = 1 << TILE_W;
  localparam PORT_W = $clog2(`KUF_PORTS);
  localparam INDEX_W = ($clog2(DATA_BITS) > DIST_W) ? $clog2(DATA_BITS) : DIST_W + 1;
  localparam ROUND_SLOT_W = `KUF_SIZE_ROUND_SLOT_W(MAX_WINDOW);
  localparam WORD_SEL_W = `KUF_FSEL_WORD_MSB - `KUF_FSEL_WORD_LSB + 1;
  localparam READ_W = `KUF_AXIL_DATA_W;
  localparam READ_PAD = READ_W * (1 << WORD_SEL_W);
  localparam RAM_ADDR_W = $clog2(LAYERS);
  localparam BASIS_W = `KUF_BASIS_W;
  localparam DESC_W = STREAM_W + BASIS_W + SEQ_W + 2 * LAYER_W + 5 + DIST_W;

  // Row and slot of every tile code, for slot counts that are not a power of two
  /* verilator lint_off UNUSEDSIGNAL */
  function [TILE_CODES*ROW_W-1:0] row_table;
    input integer slots;
    integer tile;
    integer row;
    begin
      row_table = {(TILE_CODES * ROW_W) {1'b0}};
      for (tile = 0; tile < TILES; tile = tile + 1) begin
        row = tile / slots;
        row_table[tile*ROW_W+:ROW_W] = row[ROW_W-1:0];
      end
    end
  endfunction

  function [TILE_CODES*TILE_SLOT_W-1:0] slot_table;
    input integer slots;
    integer tile;
    integer slot;
    begin
      slot_table = {(TILE_CODES * TILE_SLOT_W) {1'b0}};
      for (tile = 0; tile < TILES; tile = tile + 1) begin
        slot = tile % slots;
        slot_table[tile*TILE_SLOT_W+:TILE_SLOT_W] = slot[TILE_SLOT_W-1:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Unit states
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_EDGES = 2'd1;
  localparam [STATE_W-1:0] ST_COMMIT = 2'd2;

  // Descriptor FIFO
  reg  [DESC_W-1:0] desc_mem_reg       [0:1];
  reg               desc_write_ptr_reg;
  reg               desc_read_ptr_reg;
  reg  [       1:0] desc_count_reg;
  wire              desc_push;
  wire              desc_pop;
  wire [DESC_W-1:0] desc_in;
  wire [DESC_W-1:0] desc_head;

  assign desc_ready = rst_n && (desc_count_reg != 2'd2);
  assign desc_push = desc_valid && desc_ready;
  assign desc_in = {
    desc_stream,
    desc_basis,
    desc_last_basis,
    desc_first_seq,
    desc_layers,
    desc_commit_layers,
    desc_final,
    desc_first_of_run,
    desc_logical,
    desc_corr,
    desc_distance
  };
  assign desc_head = desc_mem_reg[desc_read_ptr_reg];

  always @(posedge clk) begin
    if (desc_push) begin
      desc_mem_reg[desc_write_ptr_reg] <= desc_in;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_write_ptr_reg <= 1'b0;
      desc_read_ptr_reg <= 1'b0;
      desc_count_reg <= 2'd0;
    end else begin
      if (desc_push) begin
        desc_write_ptr_reg <= !desc_write_ptr_reg;
      end
      if (desc_pop) begin
        desc_read_ptr_reg <= !desc_read_ptr_reg;
      end
      desc_count_reg <= desc_count_reg + {1'b0, desc_push} - {1'b0, desc_pop};
    end
  end

  // Head fields
  wire [STREAM_W-1:0] head_stream;
  wire [ BASIS_W-1:0] head_basis;
  wire                head_last_basis;
  wire [   SEQ_W-1:0] head_first_seq;
  wire [ LAYER_W-1:0] head_layers;
  wire [ LAYER_W-1:0] head_commit_layers;
  wire                head_final;
  wire                head_first_of_run;
  wire                head_logical;
  wire                head_corr;
  wire [  DIST_W-1:0] head_distance;

  assign {
    head_stream,
    head_basis,
    head_last_basis,
    head_first_seq,
    head_layers,
    head_commit_layers,
    head_final,
    head_first_of_run,
    head_logical,
    head_corr,
    head_distance
  } = desc_head;

  // Window registers
  reg  [ STATE_W-1:0] state_reg;
  reg  [STREAM_W-1:0] win_stream_reg;
  reg  [ BASIS_W-1:0] win_basis_reg;
  reg                 win_last_basis_reg;
  wire                win_z;
  reg  [   SEQ_W-1:0] win_first_seq_reg;
  reg  [ LAYER_W-1:0] win_layers_reg;
  reg  [ LAYER_W-1:0] win_commit_layers_reg;
  reg                 win_final_reg;
  reg                 win_restart_reg;
  reg                 win_logical_reg;
  reg                 win_corr_reg;
  reg  [  DIST_W-1:0] win_distance_reg;

  // Run start tracking
  reg  [   SEQ_W-1:0] run_seq_reg           [0:STREAMS-1];
  reg  [ STREAMS-1:0] run_seq_valid_reg;
  wire                head_restart;

  assign head_restart = head_first_of_run &&
      !(run_seq_valid_reg[head_stream] && (run_seq_reg[head_stream] == head_first_seq));

  // Layer bookkeeping
  reg [      LAYERS-1:0] layer_written_reg;
  reg [      LAYERS-1:0] layer_flip_reg;
  reg [       TILES-1:0] toggle_reg;

  // Edge pipeline registers
  reg                    e1_valid_reg;
  reg                    e1_end_reg;
  reg [     LAYER_W-1:0] e1_layer_reg;
  reg [      TILE_W-1:0] e1_tile_reg;
  reg [      PORT_W-1:0] e1_port_reg;
  reg                    e2_valid_reg;
  reg [     LAYER_W-1:0] e2_layer_reg;
  reg [     INDEX_W-1:0] e2_index_reg;

  // Readout registers
  reg [     LAYER_W-1:0] read_next_reg;
  reg [     LAYER_W-1:0] read_layer_reg;
  reg                    rec_valid_reg;
  reg                    rec_withdrawn_reg;
  reg                    rec_written_reg;
  reg                    row_written_reg;
  reg [       SEQ_W-1:0] rec_seq_reg;
  reg                    rec_flip_reg;

  // Marks of a correlated X window
  reg                    marks_ready_reg;

  // Write-back request
  reg                    wb_valid_reg;
  reg [ROUND_SLOT_W-1:0] wb_slot_reg;
  reg                    wb_none_reg;

  assign win_z = (win_basis_reg == `KUF_BASIS_Z);

  // Edge decode
  wire                   e1_spatial;
  wire                   e1_down;
  wire [    LAYER_W-1:0] e1_upper;
  wire                   e1_keep;
  wire                   e1_toggle;
  wire                   e1_advance;
  wire [      ROW_W-1:0] e1_row;
  wire [TILE_SLOT_W-1:0] e1_slot;
  wire [     DIST_W-1:0] array_a;
  wire [     DIST_W-1:0] array_b;
  wire [     DIST_W-1:0] phys_r;
  wire [     DIST_W-1:0] phys_c;
  wire [    INDEX_W-1:0] phys_index;
  wire                   e1_support;

  assign e1_spatial = (e1_port_reg < `KUF_PORT_UP);
  assign e1_down = (e1_port_reg == `KUF_PORT_DOWN);
  assign e1_upper = e1_down ? e1_layer_reg : e1_layer_reg + 1'b1;
  assign e1_keep = e1_spatial && (e1_layer_reg < win_commit_layers_reg);
  assign e1_toggle = !e1_spatial && (e1_upper == win_commit_layers_reg) &&
      (win_commit_layers_reg < win_layers_reg);

  // A kept spatial edge needs the RAM port, which the write of the previous
  // edge holds for one cycle, and the end beat waits for that write too.
  assign e1_advance = e1_valid_reg && !((e1_keep || e1_end_reg) && e2_valid_reg);

  assign edge_ready = rst_n && (state_reg == ST_EDGES) &&
      (!e1_valid_reg || (e1_advance && !e1_end_reg));

  // Data qubit of the port in array and physical coordinates
  generate
    if (SLOTS_POW2) begin : g_split_bits
      assign e1_row  = e1_tile_reg[TILE_SLOT_W+:ROW_W];
      assign e1_slot = e1_tile_reg[TILE_SLOT_W-1:0];
    end else begin : g_split_table
      localparam [TILE_CODES*ROW_W-1:0] ROW_OF = row_table(SLOTS);
      localparam [TILE_CODES*TILE_SLOT_W-1:0] SLOT_OF = slot_table(SLOTS);
      assign e1_row  = ROW_OF[e1_tile_reg*ROW_W+:ROW_W];
      assign e1_slot = SLOT_OF[e1_tile_reg*TILE_SLOT_W+:TILE_SLOT_W];
    end
  endgenerate
  assign array_a = {{(DIST_W - ROW_W) {1'b0}}, e1_row} + {{(DIST_W - 1) {1'b0}}, e1_port_reg[1]} -
      1'b1;
  assign array_b = {{(DIST_W - TILE_SLOT_W - 1) {1'b0}}, e1_slot, 1'b0} +
      {{(DIST_W - 1) {1'b0}}, !e1_row[0]} + {{(DIST_W - 1) {1'b0}}, e1_port_reg[0]};
  assign phys_r = win_z ? array_b : array_a;
  assign phys_c = win_z ? (win_distance_reg - 1'b1 - array_a) : array_b;
  assign phys_index = phys_r * win_distance_reg + {{(INDEX_W - DIST_W) {1'b0}}, phys_c};

  // X-basis observable runs down column 0, Z-basis along row 0
  assign e1_support = win_z ? (phys_r == {DIST_W{1'b0}}) : (phys_c == {DIST_W{1'b0}});

  // One-hot layer and tile selects, so no index reaches past the vectors
  wire [LAYERS-1:0] e1_layer_bit;
  wire [LAYERS-1:0] e2_layer_bit;
  wire [LAYERS-1:0] read_next_bit;
  wire [LAYERS-1:0] mark_layer_bit;
  wire [ TILES-1:0] e1_tile_bit;
  wire              e2_written;
  wire              read_written;
  wire              mark_written;

  assign e1_layer_bit = {{(LAYERS - 1) {1'b0}}, 1'b1} << e1_layer_reg;
  assign e2_layer_bit = {{(LAYERS - 1) {1'b0}}, 1'b1} << e2_layer_reg;
  assign read_next_bit = {{(LAYERS - 1) {1'b0}}, 1'b1} << read_next_reg;
  assign mark_layer_bit = {{(LAYERS - 1) {1'b0}}, 1'b1} << mark_rd_layer;
  assign e1_tile_bit = {{(TILES - 1) {1'b0}}, 1'b1} << e1_tile_reg;
  assign e2_written = |(layer_written_reg & e2_layer_bit);
  assign read_written = |(layer_written_reg & read_next_bit);
  assign mark_written = |(layer_written_reg & mark_layer_bit);

  // Mask RAM port
  reg                   ram_ce;
  reg                   ram_we;
  reg  [RAM_ADDR_W-1:0] ram_addr;
  wire [ DATA_BITS-1:0] ram_rdata;
  wire [ DATA_BITS-1:0] ram_old;
  wire [ DATA_BITS-1:0] ram_wdata;
  wire [ DATA_BITS-1:0] row_mask;
  wire                  read_due;
  wire                  read_issue;
  wire                  rec_reread;
  wire                  rec_fire;

  // A mark read takes the port in the cycle it is given. A record read due
  // then waits a cycle, and a withdrawn record's row is read again in the
  // first cycle without a mark read.
  assign read_due = (state_reg == ST_COMMIT) && (!rec_valid_reg || rec_fire) &&
      (read_next_reg != win_commit_layers_reg);
  assign read_issue = read_due && !mark_rd_valid;
  assign rec_reread = rec_withdrawn_reg && !mark_rd_valid;

  always @(*) begin
    ram_ce   = 1'b0;
    ram_we   = 1'b0;
    ram_addr = e1_layer_reg[RAM_ADDR_W-1:0];
    if (mark_rd_valid) begin
      ram_ce   = 1'b1;
      ram_addr = mark_rd_layer[RAM_ADDR_W-1:0];
    end else if (e2_valid_reg) begin
      ram_ce   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = e2_layer_reg[RAM_ADDR_W-1:0];
    end else if (e1_advance && e1_keep && !e1_end_reg) begin
      ram_ce = 1'b1;
    end else if (read_issue) begin
      ram_ce   = 1'b1;
      ram_addr = read_next_reg[RAM_ADDR_W-1:0];
    end else if (rec_reread) begin
      ram_ce   = 1'b1;
      ram_addr = read_layer_reg[RAM_ADDR_W-1:0];
    end
  end

  assign ram_old   = e2_written ? ram_rdata : {DATA_BITS{1'b0}};
  assign ram_wdata = ram_old ^ ({{(DATA_BITS - 1) {1'b0}}, 1'b1} << e2_index_reg);

  // Unwritten rows read as zero, which stands in for clearing the RAM
  assign row_mask  = row_written_reg ? ram_rdata : {DATA_BITS{1'b0}};

  kuf_ram_sp #(
      .DEPTH(LAYERS),
      .WIDTH(DATA_BITS)
  ) u_mask_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Control
  wire window_start;
  wire edges_done;
  wire wb_fire;
  wire read_last;

  assign window_start = (state_reg == ST_IDLE) && (desc_count_reg != 2'd0) && !rec_valid_reg &&
      !wb_valid_reg && !marks_ready_reg;
  assign desc_pop = window_start;
  assign edges_done = (state_reg == ST_EDGES) && e1_advance && e1_end_reg;
  assign rec_fire = rec_valid && rec_ready;
  assign wb_fire = wb_valid_reg && wb_ready;
  assign read_last = (state_reg == ST_COMMIT) && !rec_valid_reg &&
      (read_next_reg == win_commit_layers_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (window_start) begin
            state_reg <= ST_EDGES;
          end
        end
        ST_EDGES: begin
          if (edges_done) begin
            state_reg <= ST_COMMIT;
          end
        end
        ST_COMMIT: begin
          if (read_last) begin
            state_reg <= ST_IDLE;
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // Window fields
  always @(posedge clk) begin
    if (window_start) begin
      win_stream_reg <= head_stream;
      win_basis_reg <= head_basis;
      win_last_basis_reg <= head_last_basis;
      win_first_seq_reg <= head_first_seq;
      win_layers_reg <= head_layers;
      win_commit_layers_reg <= head_commit_layers;
      win_final_reg <= head_final;
      win_logical_reg <= head_logical;
      win_corr_reg <= head_corr;
      win_distance_reg <= head_distance;
    end
  end

  // Edge stage 1
  always @(posedge clk) begin
    if (!rst_n) begin
      e1_valid_reg <= 1'b0;
      e1_end_reg   <= 1'b0;
    end else if (edge_valid && edge_ready) begin
      e1_valid_reg <= 1'b1;
      e1_end_reg   <= edge_end;
    end else if (e1_advance) begin
      e1_valid_reg <= 1'b0;
      e1_end_reg   <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (edge_valid && edge_ready) begin
      e1_layer_reg <= edge_layer;
      e1_tile_reg  <= edge_tile;
      e1_port_reg  <= edge_port;
    end
  end

  // Edge stage 2 (mask write)
  always @(posedge clk) begin
    if (!rst_n) begin
      e2_valid_reg <= 1'b0;
    end else begin
      e2_valid_reg <= e1_advance && e1_keep && !e1_end_reg;
    end
  end

  always @(posedge clk) begin
    if (e1_advance && e1_keep) begin
      e2_layer_reg <= e1_layer_reg;
      e2_index_reg <= phys_index;
    end
  end

  // Layer written and flip bits, commit-line toggles
  always @(posedge clk) begin
    if (!rst_n) begin
      layer_written_reg <= {LAYERS{1'b0}};
      layer_flip_reg <= {LAYERS{1'b0}};
      toggle_reg <= {TILES{1'b0}};
    end else if (window_start) begin
      layer_written_reg <= {LAYERS{1'b0}};
      layer_flip_reg <= {LAYERS{1'b0}};
      toggle_reg <= {TILES{1'b0}};
    end else begin
      if (e2_valid_reg) begin
        layer_written_reg <= layer_written_reg | e2_layer_bit;
      end
      if (e1_advance && !e1_end_reg && e1_keep && e1_support) begin
        layer_flip_reg <= layer_flip_reg ^ e1_layer_bit;
      end
      if (e1_advance && !e1_end_reg && e1_toggle) begin
        toggle_reg <= toggle_reg ^ e1_tile_bit;
      end
    end
  end

  assign busy = (state_reg != ST_IDLE) || (desc_count_reg != 2'd0) || rec_valid_reg || wb_valid_reg;

  // Write-back request
  always @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_reg <= 1'b0;
    end else if (edges_done) begin
      wb_valid_reg <= 1'b1;
    end else if (wb_fire) begin
      wb_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (edges_done) begin
      wb_slot_reg <= win_first_seq_reg[ROUND_SLOT_W-1:0] + win_commit_layers_reg[ROUND_SLOT_W-1:0];
      wb_none_reg <= win_final_reg || (toggle_reg == {TILES{1'b0}});
    end
  end

  assign wb_valid  = wb_valid_reg;
  assign wb_stream = win_stream_reg;
  assign wb_slot   = wb_slot_reg;
  assign wb_basis  = win_basis_reg;
  assign wb_large  = LARGE_BUILD && (win_distance_reg > `KUF_SMALL_DIST_MAX);
  assign wb_none   = wb_none_reg;
  assign wb_toggle = toggle_reg;

  // Readout
  always @(posedge clk) begin
    if (window_start) begin
      read_next_reg <= {LAYER_W{1'b0}};
    end else if (read_issue) begin
      read_next_reg <= read_next_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (read_issue) begin
      read_layer_reg <= read_next_reg;
    end
  end

  // Frames and observables
  wire                         restart_pending;
  wire                         restart_now;
  wire                         update_pauli;
  wire                         update_flip;
  reg  [          STREAMS-1:0] frame_x_valid_reg;
  reg  [          STREAMS-1:0] frame_z_valid_reg;
  reg  [          STREAMS-1:0] obs_x_reg;
  reg  [          STREAMS-1:0] obs_z_reg;
  reg  [          STREAMS-1:0] obs_x_valid_reg;
  reg  [          STREAMS-1:0] obs_z_valid_reg;
  wire                         obs_old;
  wire                         obs_new;
  wire [STREAMS*DATA_BITS-1:0] frame_x_flat;
  wire [STREAMS*DATA_BITS-1:0] frame_z_flat;

  // X-basis windows correct Z errors, so they update the Z frame
  assign update_pauli = !win_z;
  assign restart_pending = (read_layer_reg == {LAYER_W{1'b0}}) && win_restart_reg;
  assign restart_now = rec_fire && restart_pending;
  assign update_flip = rec_flip_reg;
  assign obs_old = win_z ?
      (obs_z_valid_reg[win_stream_reg] && obs_z_reg[win_stream_reg]) :
      (obs_x_valid_reg[win_stream_reg] && obs_x_reg[win_stream_reg]);
  assign obs_new = (obs_old && !restart_pending) ^ update_flip;

  always @(posedge clk) begin
    if (!rst_n) begin
      win_restart_reg   <= 1'b0;
      run_seq_valid_reg <= {STREAMS{1'b0}};
    end else if (window_start) begin
      win_restart_reg <= head_restart;
    end else if (restart_now) begin
      win_restart_reg <= 1'b0;
      run_seq_valid_reg[win_stream_reg] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (restart_now) begin
      run_seq_reg[win_stream_reg] <= win_first_seq_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_x_valid_reg <= {STREAMS{1'b0}};
      frame_z_valid_reg <= {STREAMS{1'b0}};
      obs_x_valid_reg   <= {STREAMS{1'b0}};
      obs_z_valid_reg   <= {STREAMS{1'b0}};
    end else if (rec_fire) begin
      if (restart_now) begin
        frame_x_valid_reg[win_stream_reg] <= 1'b0;
        frame_z_valid_reg[win_stream_reg] <= 1'b0;
        obs_x_valid_reg[win_stream_reg]   <= 1'b0;
        obs_z_valid_reg[win_stream_reg]   <= 1'b0;
      end
      if (update_pauli) begin
        frame_z_valid_reg[win_stream_reg] <= 1'b1;
      end else begin
        frame_x_valid_reg[win_stream_reg] <= 1'b1;
      end
      if (win_z) begin
        obs_z_valid_reg[win_stream_reg] <= 1'b1;
      end else begin
        obs_x_valid_reg[win_stream_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rec_fire) begin
      if (win_z) begin
        obs_z_reg[win_stream_reg] <= obs_new;
      end else begin
        obs_x_reg[win_stream_reg] <= obs_new;
      end
    end
  end

  // Frame storage: only stream 0 can run above the small distances
  genvar stream;
  generate
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : g_frame
      localparam WIDTH = (stream == 0) ? DATA_BITS : SMALL_BITS;
      reg  [WIDTH-1:0] frame_x_reg;
      reg  [WIDTH-1:0] frame_z_reg;
      wire             hit;
      wire [WIDTH-1:0] old_x;
      wire [WIDTH-1:0] old_z;

      assign hit   = rec_fire && (win_stream_reg == stream);
      assign old_x = (frame_x_valid_reg[stream] && !restart_now) ? frame_x_reg : {WIDTH{1'b0}};
      assign old_z = (frame_z_valid_reg[stream] && !restart_now) ? frame_z_reg : {WIDTH{1'b0}};

      always @(posedge clk) begin
        if (hit && update_pauli) begin
          frame_z_reg <= old_z ^ row_mask[WIDTH-1:0];
        end
        if (hit && !update_pauli) begin
          frame_x_reg <= old_x ^ row_mask[WIDTH-1:0];
        end
      end

      if (WIDTH < DATA_BITS) begin : g_pad
        assign frame_x_flat[stream*DATA_BITS+:DATA_BITS] = {
          {(DATA_BITS - WIDTH) {1'b0}}, frame_x_valid_reg[stream] ? frame_x_reg : {WIDTH{1'b0}}
        };
        assign frame_z_flat[stream*DATA_BITS+:DATA_BITS] = {
          {(DATA_BITS - WIDTH) {1'b0}}, frame_z_valid_reg[stream] ? frame_z_reg : {WIDTH{1'b0}}
        };
      end else begin : g_full
        assign frame_x_flat[stream*DATA_BITS+:DATA_BITS] =
            frame_x_valid_reg[stream] ? frame_x_reg : {WIDTH{1'b0}};
        assign frame_z_flat[stream*DATA_BITS+:DATA_BITS] =
            frame_z_valid_reg[stream] ? frame_z_reg : {WIDTH{1'b0}};
      end
    end
  endgenerate

  // Frame read port
  wire [DATA_BITS-1:0] frame_pick;
  wire [ READ_PAD-1:0] frame_pad;
  reg  [   READ_W-1:0] frame_rd_data_reg;

  assign frame_pick = frame_rd_pauli ? frame_z_flat[frame_rd_stream*DATA_BITS+:DATA_BITS] :
      frame_x_flat[frame_rd_stream*DATA_BITS+:DATA_BITS];
  assign frame_pad = {{(READ_PAD - DATA_BITS) {1'b0}}, frame_pick};

  always @(posedge clk) begin
    frame_rd_data_reg <= frame_pad[frame_rd_word*READ_W+:READ_W];
  end

  assign frame_rd_data = frame_rd_data_reg;

  genvar obs_stream;
  generate
    for (obs_stream = 0; obs_stream < STREAMS; obs_stream = obs_stream + 1) begin : g_obs
      assign observables[2*obs_stream]   = obs_x_valid_reg[obs_stream] && obs_x_reg[obs_stream];
      assign observables[2*obs_stream+1] = obs_z_valid_reg[obs_stream] && obs_z_reg[obs_stream];
    end
  endgenerate

  // Record offered to the output
  always @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_reg <= 1'b0;
    end else if (read_issue) begin
      rec_valid_reg <= 1'b1;
    end else if (rec_fire) begin
      rec_valid_reg <= 1'b0;
    end
  end

  // A record's row can be displaced by a mark read, so the written flag on
  // the RAM output follows every read and the record keeps its own copy.
  always @(posedge clk) begin
    if (read_issue) begin
      rec_written_reg <= read_written;
      rec_flip_reg <= |(layer_flip_reg & read_next_bit);
    end
  end

  always @(posedge clk) begin
    if (mark_rd_valid) begin
      row_written_reg <= mark_written;
    end else if (read_issue) begin
      row_written_reg <= read_written;
    end else if (rec_reread) begin
      row_written_reg <= rec_written_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_withdrawn_reg <= 1'b0;
    end else if (mark_rd_valid && rec_valid_reg && !rec_fire) begin
      rec_withdrawn_reg <= 1'b1;
    end else if (rec_reread) begin
      rec_withdrawn_reg <= 1'b0;
    end
  end

  // Fold report
  always @(posedge clk) begin
    if (!rst_n) begin
      marks_ready_reg <= 1'b0;
    end else if (edges_done && win_corr_reg && !win_z) begin
      marks_ready_reg <= 1'b1;
    end else if (mark_rd_valid && mark_rd_last) begin
      marks_ready_reg <= 1'b0;
    end
  end

  assign marks_ready  = marks_ready_reg;
  assign mark_rd_data = row_mask;

  // Records leave in round order, so the sequence number counts up from the
  // window's first round instead of adding the layer in the read cycle.
  always @(posedge clk) begin
    if (window_start) begin
      rec_seq_reg <= head_first_seq;
    end else if (rec_fire) begin
      rec_seq_reg <= rec_seq_reg + 1'b1;
    end
  end

  // The mask RAM holds its read data until the next read. A record read is
  // issued only in the cycle the output takes the record, and a mark read
  // withdraws the record until its row is read again, so the record mask is
  // taken from the RAM.
  assign rec_valid = rec_valid_reg && !rec_withdrawn_reg;
  assign rec_stream = win_stream_reg;
  assign rec_basis = win_z;
  assign rec_last_basis = win_last_basis_reg;
  assign rec_seq = rec_seq_reg;
  assign rec_logical = win_logical_reg;
  assign rec_distance = win_distance_reg;
  assign rec_mask = row_mask;
  assign rec_flip = rec_flip_reg;
  assign rec_obs = obs_new;

endmodule
