// Formal harness of one tile of the 3x3x4 array for the per-tile progress proofs

`include "kuf_defs.vh"

module kuf_tile_formal #(
    parameter ROWS      = 3,
    parameter SLOTS     = 3,
    parameter LAYERS    = 4,
    parameter ACK_WAIT  = 8,
    parameter SCAN_WAIT = ACK_WAIT + 6
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire [          `KUF_TILE_W-1:0] position_row,
    input wire [          `KUF_TILE_W-1:0] position_slot,
    input wire [          `KUF_DIST_W-1:0] cfg_distance,
    input wire [         `KUF_LAYER_W-1:0] cfg_layers,
    input wire [         `KUF_LAYER_W-1:0] cfg_commit_layers,
    input wire                             cfg_final,
    input wire                             cfg_time_edges,
    input wire [ `KUF_CLASS_WEIGHTS_W-1:0] cfg_weights,
    input wire                             cmd_valid,
    input wire [           `KUF_CMD_W-1:0] cmd_code,
    input wire                             load_valid,
    input wire [         `KUF_LAYER_W-1:0] load_layer,
    input wire                             load_defect,
    input wire [           `KUF_LINKS-1:0] load_erasure,
    input wire                             load_time_erasure,
    input wire                             acc_valid,
    input wire [        `KUF_ACC_OP_W-1:0] acc_op,
    input wire [         `KUF_LAYER_W-1:0] acc_layer,
    input wire [          `KUF_TILE_W-1:0] acc_tile,
    input wire                             min_mode,
    input wire [           `KUF_LINKS-1:0] lo_ack,
    input wire [           `KUF_LINKS-1:0] li_req,
    input wire [`KUF_LINKS*`KUF_MSG_W-1:0] li_data,
    input wire                             tok_ready
);

  localparam LINKS = `KUF_LINKS;
  localparam MSG_W = `KUF_MSG_W;

  wire [LINKS-1:0] lo_req;
  wire [LINKS*MSG_W-1:0] lo_data;
  wire [LINKS-1:0] li_ack;
  wire resp_valid;
  wire [`KUF_WORD_W-1:0] resp_word;
  wire resp_down_full;
  wire [`KUF_PORTS-1:0] resp_far_visited;
  wire [`KUF_PORTS-1:0] resp_role_edge;
  wire [`KUF_PORTS-1:0] resp_role_boundary;
  wire min_valid;
  wire [`KUF_LAYER_W-1:0] min_layer;
  wire tok_valid;
  wire [`KUF_ID_W-1:0] tok_root;
  wire cpl_active;
  wire cpl_odd;

  // Position and roles. The tile sits at any position of the array, chosen
  // freely and held from reset, and its pins take that position's outputs of
  // the array's own row and column decode for the configured distance. The
  // access selects come from a one-stage decode of the free target, so they
  // are any pattern the decode can produce.
  localparam TILE_W = `KUF_TILE_W;

  wire [ROWS-1:0] row_code;
  wire [ROWS-1:0] row_north;
  wire [ROWS-1:0] row_south;
  wire [2*SLOTS-1:0] column_code;
  wire [2*SLOTS-1:0] column_west;
  wire [2*SLOTS-1:0] column_east;
  wire [ROWS-1:0] acc_row;
  wire [SLOTS-1:0] acc_slot;

  kuf_tile_decode #(
      .ROWS (ROWS),
      .SLOTS(SLOTS),
      .DEPTH(1)
  ) u_decode (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_distance(cfg_distance),
      .acc_tile    (acc_tile),
      .row_code    (row_code),
      .row_north   (row_north),
      .row_south   (row_south),
      .column_code (column_code),
      .column_west (column_west),
      .column_east (column_east),
      .acc_row     (acc_row),
      .acc_slot    (acc_slot)
  );

  reg [TILE_W-1:0] row_past;
  reg [TILE_W-1:0] slot_past;

  always @(posedge clk) begin
    row_past  <= position_row;
    slot_past <= position_slot;
  end

  always @* begin
    assume (position_row < ROWS && position_slot < SLOTS);
    if (rst_n) begin
      assume (position_row == row_past && position_slot == slot_past);
    end
  end

  wire even = !position_row[0];
  wire [TILE_W-1:0] column_index = 2 * position_slot + even;
  wire [TILE_W-1:0] id_base = position_row * SLOTS + position_slot + 1'b1;
  wire [ROWS+1:0] acc_row_edge = {1'b0, acc_row, 1'b0};
  wire [SLOTS+1:0] acc_slot_edge = {1'b0, acc_slot, 1'b0};

  kuf_tile #(
      .LAYERS(LAYERS),
      .TILES (ROWS * SLOTS)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .scan_en           (1'b0),
      .id_base           (id_base),
      .row_code          (row_code[position_row]),
      .row_north         (row_north[position_row]),
      .row_south         (row_south[position_row]),
      .column_code       (column_code[column_index]),
      .column_west       (column_west[column_index]),
      .column_east       (column_east[column_index]),
      .cfg_layers        (cfg_layers),
      .cfg_commit_layers (cfg_commit_layers),
      .cfg_final         (cfg_final),
      .cfg_time_edges    (cfg_time_edges),
      .cfg_weights       (cfg_weights),
      .cmd_valid         (cmd_valid),
      .cmd_code          (cmd_code),
      .load_valid        (load_valid),
      .load_layer        (load_layer),
      .load_defect       (load_defect),
      .load_erasure      (load_erasure),
      .load_time_erasure (load_time_erasure),
      .acc_valid         (acc_valid),
      .acc_op            (acc_op),
      .acc_layer         (acc_layer),
      .acc_row_north     (acc_row_edge[position_row]),
      .acc_row_own       (acc_row_edge[position_row+1]),
      .acc_row_south     (acc_row_edge[position_row+2]),
      .acc_slot_west     (acc_slot_edge[position_slot+even]),
      .acc_slot_own      (acc_slot_edge[position_slot+1]),
      .acc_slot_east     (acc_slot_edge[position_slot+1+even]),
      .min_mode          (min_mode),
      .lo_req            (lo_req),
      .lo_data           (lo_data),
      .lo_ack            (lo_ack),
      .li_req            (li_req),
      .li_data           (li_data),
      .li_ack            (li_ack),
      .resp_valid        (resp_valid),
      .resp_word         (resp_word),
      .resp_down_full    (resp_down_full),
      .resp_far_visited  (resp_far_visited),
      .resp_role_edge    (resp_role_edge),
      .resp_role_boundary(resp_role_boundary),
      .min_valid         (min_valid),
      .min_layer         (min_layer),
      .tok_valid         (tok_valid),
      .tok_root          (tok_root),
      .tok_ready         (tok_ready),
      .cpl_active        (cpl_active),
      .cpl_odd           (cpl_odd)
  );

  // One clock edge per two solver steps
  kuf_formal_clock u_clock (
      .clk(clk)
  );

  // A tile sees a command only while it and its links are quiet
  reg [1:0] calm_reg = 2'd0;

  wire links_idle = !(|li_req) && !(|lo_ack) && !(|lo_req) && !(|li_ack);

  always @(posedge clk) begin
    if (!rst_n) begin
      calm_reg <= 2'd0;
    end else begin
      calm_reg <= (cpl_active || tok_valid || !links_idle || cmd_valid || load_valid || acc_valid) ?
          2'd0 : (calm_reg == 2'd3 ? calm_reg : calm_reg + 1'b1);
    end
  end

  // Window manager rules, with reset and configuration
  wire past_valid;

  kuf_formal_rules #(
      .LAYERS(LAYERS),
      .TILES (ROWS * SLOTS)
  ) u_rules (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_distance     (cfg_distance),
      .cfg_layers       (cfg_layers),
      .cfg_commit_layers(cfg_commit_layers),
      .cfg_final        (cfg_final),
      .cfg_time_edges   (cfg_time_edges),
      .cfg_basis        (1'b0),
      .cfg_weights      (cfg_weights),
      .cmd_valid        (cmd_valid),
      .cmd_code         (cmd_code),
      .load_valid       (load_valid),
      .load_layer       (load_layer),
      .acc_valid        (acc_valid),
      .acc_op           (acc_op),
      .acc_layer        (acc_layer),
      .acc_tile         (acc_tile),
      .phase_over       (calm_reg == 2'd3),
      .past_valid       (past_valid)
  );

  // Neighbours keep the four-phase order: a sender raises req on a low ack,
  // holds it and its data until ack and drops it in the next cycle, and a
  // receiver drops ack in the cycle after req falls. While the inputs rest a
  // receiver acknowledges within ACK_WAIT cycles, which a_ack_in_time below
  // proves for this tile as a receiver.
  reg [LINKS-1:0] li_req_past = {LINKS{1'b0}};
  reg [LINKS-1:0] li_ack_past = {LINKS{1'b0}};
  reg [LINKS*MSG_W-1:0] li_data_past;
  reg [LINKS-1:0] lo_req_past = {LINKS{1'b0}};
  reg [LINKS-1:0] lo_ack_past = {LINKS{1'b0}};

  always @(posedge clk) begin
    li_req_past <= li_req;
    li_ack_past <= li_ack;
    li_data_past <= li_data;
    lo_req_past <= lo_req;
    lo_ack_past <= lo_ack;
  end

  wire input_event = cmd_valid || load_valid || acc_valid;

  genvar port;
  generate
    for (port = 0; port < LINKS; port = port + 1) begin : g_port
      wire [MSG_W-1:0] data = li_data[port*MSG_W+:MSG_W];
      reg [7:0] ack_wait_reg = 8'd0;
      reg [7:0] serve_wait_reg = 8'd0;

      always @(posedge clk) begin
        if (!rst_n || input_event || !lo_req[port] || lo_ack[port]) begin
          ack_wait_reg <= 8'd0;
        end else if (ack_wait_reg != 8'hff) begin
          ack_wait_reg <= ack_wait_reg + 1'b1;
        end
        if (!rst_n || input_event || !li_req[port] || li_ack[port]) begin
          serve_wait_reg <= 8'd0;
        end else if (serve_wait_reg != 8'hff) begin
          serve_wait_reg <= serve_wait_reg + 1'b1;
        end
      end

      always @* begin
        if (!rst_n || !past_valid) begin
          assume (!li_req[port] && !lo_ack[port]);
        end else begin
          if (!li_req_past[port] && li_req[port]) assume (!li_ack_past[port]);
          if (li_req_past[port] && !li_ack_past[port]) begin
            assume (li_req[port]);
            assume (data == li_data_past[port*MSG_W+:MSG_W]);
          end
          if (li_req_past[port] && li_ack_past[port]) assume (!li_req[port]);
          if (!lo_req_past[port]) assume (!lo_ack[port]);
          if (lo_req_past[port] && lo_ack_past[port]) assume (lo_ack[port]);
        end
        assume (data[`KUF_M_LAYER_LSB+:`KUF_LAYER_W] < cfg_layers);
        assume (ack_wait_reg < ACK_WAIT);
      end

`ifdef KUF_FORMAL_TILE_ACK
      always @(posedge clk) begin
        if (rst_n) begin
          a_ack_in_time : assert (serve_wait_reg < ACK_WAIT);
        end
      end
`endif
    end
  endgenerate

  // No stall: while a tile is active with nothing arriving it takes its next
  // scan within SCAN_WAIT cycles. The scan pick (take_scan of the job pick)
  // is the one signal read from inside the tile.
  reg [7:0] stall_reg = 8'd0;

  always @(posedge clk) begin
    if (!rst_n || input_event || (|li_req) || (tok_valid && !tok_ready) || !cpl_active ||
        dut.u_select.take_scan) begin
      stall_reg <= 8'd0;
    end else if (stall_reg != 8'hff) begin
      stall_reg <= stall_reg + 1'b1;
    end
  end

`ifdef KUF_FORMAL_TILE_PROGRESS
  always @(posedge clk) begin
    if (rst_n) begin
      a_scan_in_time : assert (stall_reg < SCAN_WAIT);
    end
  end
`endif

  // Reachability witness, run as a proof that must fail: an active tile can
  // wait several cycles for its next scan, so a_scan_in_time is not vacuous
`ifdef KUF_FORMAL_REACH_STALL
  always @(posedge clk) begin
    if (rst_n) begin
      r_stall : assert (stall_reg < 8);
    end
  end
`endif

  // Reachability witness, run as a proof that must fail: in MERGE a root
  // message makes an edge of weight 3 or more newly full, so the free weights
  // reach the tile's edge rule
`ifdef KUF_FORMAL_REACH_FULL
  wire [2:0] weight_slot = (dut.r1_port_reg == `KUF_PORT_UP || dut.r1_port_reg == `KUF_PORT_DOWN) ? 3'd2 :
      (dut.r1_port_reg == `KUF_PORT_NW || dut.r1_port_reg == `KUF_PORT_SE) ? 3'd0 : 3'd1;
  wire [`KUF_WEIGHT_W-1:0] port_weight = cfg_weights[weight_slot*`KUF_WEIGHT_W+:`KUF_WEIGHT_W];
  wire root_job = dut.r1_valid_reg && dut.r1_source_reg == 2'd2 && dut.r1_kind_reg == 2'd0 &&
      dut.phase_reg == 2'd1;

  always @(posedge clk) begin
    if (rst_n) begin
      r_full : assert (!(root_job && dut.u_update.newly_full && port_weight >= 3'd3));
    end
  end
`endif

  wire unused = &{1'b0, lo_data, resp_valid, resp_word, resp_down_full, resp_far_visited,
      resp_role_edge, resp_role_boundary, min_valid, min_layer, tok_root, cpl_odd, min_mode};

endmodule
