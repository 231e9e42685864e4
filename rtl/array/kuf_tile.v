`include "kuf_defs.vh"

// Vertex tile: one stabilizer of the array with every layer of the window.
// Each cycle a two-stage pipeline picks one job (load, access, incoming
// message, time push or scan), registers it, then reads, updates and writes
// back the addressed layer word in a single stage, so back-to-back updates of
// one layer always see each other. Every bit of a layer word, busy included,
// changes only through that write, so the store has no per-layer logic but
// its clock gate. Scans start a layer only when every output register is
// free, so the pipeline never waits on a neighbour. The tile knows nothing of
// its position: port roles, access selects and the ID base come in on pins
// from the array, so one netlist serves every position, and so do the four
// class weights of the window.
module kuf_tile #(
    parameter LAYERS = `KUF_LAYERS,
    parameter TILES  = `KUF_TILES
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             scan_en,
    input  wire [          `KUF_TILE_W-1:0] id_base,
    input  wire                             row_code,
    input  wire                             row_north,
    input  wire                             row_south,
    input  wire                             column_code,
    input  wire                             column_west,
    input  wire                             column_east,
    input  wire [         `KUF_LAYER_W-1:0] cfg_layers,
    input  wire [         `KUF_LAYER_W-1:0] cfg_commit_layers,
    input  wire                             cfg_final,
    input  wire                             cfg_time_edges,
    input  wire [ `KUF_CLASS_WEIGHTS_W-1:0] cfg_weights,
    input  wire                             cmd_valid,
    input  wire [           `KUF_CMD_W-1:0] cmd_code,
    input  wire                             load_valid,
    input  wire [         `KUF_LAYER_W-1:0] load_layer,
    input  wire                             load_defect,
    input  wire [           `KUF_LINKS-1:0] load_erasure,
    input  wire                             load_time_erasure,
    input  wire                             acc_valid,
    input  wire [        `KUF_ACC_OP_W-1:0] acc_op,
    input  wire [         `KUF_LAYER_W-1:0] acc_layer,
    input  wire                             acc_row_north,
    input  wire                             acc_row_own,
    input  wire                             acc_row_south,
    input  wire                             acc_slot_west,
    input  wire                             acc_slot_own,
    input  wire                             acc_slot_east,
    input  wire                             min_mode,
    output wire [           `KUF_LINKS-1:0] lo_req,
    output wire [`KUF_LINKS*`KUF_MSG_W-1:0] lo_data,
    input  wire [           `KUF_LINKS-1:0] lo_ack,
    input  wire [           `KUF_LINKS-1:0] li_req,
    input  wire [`KUF_LINKS*`KUF_MSG_W-1:0] li_data,
    output wire [           `KUF_LINKS-1:0] li_ack,
    output wire                             resp_valid,
    output wire [          `KUF_WORD_W-1:0] resp_word,
    output wire                             resp_down_full,
    output wire [           `KUF_PORTS-1:0] resp_far_visited,
    output wire [           `KUF_PORTS-1:0] resp_role_edge,
    output wire [           `KUF_PORTS-1:0] resp_role_boundary,
    output wire                             min_valid,
    output wire [         `KUF_LAYER_W-1:0] min_layer,
    output wire                             tok_valid,
    output wire [            `KUF_ID_W-1:0] tok_root,
    input  wire                             tok_ready,
    output wire                             cpl_active,
    output wire                             cpl_odd
);

  localparam WORD_W = `KUF_WORD_W;
  localparam LAYER_W = `KUF_LAYER_W;
  localparam ID_W = `KUF_ID_W;
  localparam MSG_W = `KUF_MSG_W;
  localparam LINKS = `KUF_LINKS;
  localparam PORTS = `KUF_PORTS;
  localparam GROWTH_W = `KUF_GROWTH_W;
  localparam UP_FULL = `KUF_W_FULL_LSB + `KUF_PORT_UP;
  localparam FLAGS_LSB = `KUF_W_FULL_LSB;

  // Layer write geometry, matching the read in stage 1
  localparam LANE_W = 2;
  localparam LANES = 1 << LANE_W;
  localparam GROUPS = (LAYERS + LANES - 1) / LANES;

  localparam [1:0] SOURCE_SCAN = 2'd3;

  localparam [1:0] PHASE_IDLE = 2'd0;
  localparam [1:0] PHASE_MERGE = 2'd1;
  localparam [1:0] PHASE_GROW = 2'd3;

  // Registers
  reg  [              1:0] phase_reg;
  reg                      contact_pass_reg;

  reg                      r1_valid_reg;
  reg  [              1:0] r1_source_reg;
  reg  [      LAYER_W-1:0] r1_layer_reg;
  reg  [              1:0] r1_kind_reg;
  reg  [         ID_W-1:0] r1_root_reg;
  reg  [     GROWTH_W-1:0] r1_need_reg;
  reg  [              2:0] r1_port_reg;

  reg  [        LINKS-1:0] lo_req_reg;
  reg  [        LINKS-1:0] li_ack_reg;
  reg                      push_up_reg;
  reg                      push_down_reg;
  reg                      tok_valid_reg;
  reg  [      LAYER_W-1:0] msg_layer_reg;
  reg                      msg_kind_reg;
  reg  [         ID_W-1:0] msg_root_reg;
  reg  [     GROWTH_W-1:0] msg_growth_reg;

  reg                      resp_valid_reg;
  reg  [WORD_W-FLAGS_LSB-1:0] resp_flags_reg;
  reg                      resp_down_full_reg;
  reg  [        PORTS-1:0] resp_far_visited_reg;
  reg  [              1:0] resp_time_edge_reg;
  reg                      resp_up_boundary_reg;

  reg                      min_valid_reg;
  reg  [      LAYER_W-1:0] min_layer_reg;
  reg                      cpl_active_reg;
  reg                      cpl_odd_reg;
  reg                      probe_turn_reg;
  reg                      scan_pending_reg;
  reg                      r1_done_reg;

  // Layer store columns
  wire [LAYERS*WORD_W-1:0] store_flat;
  wire [       LAYERS-1:0] busy_col;
  wire [       LAYERS-1:0] parity_col;
  wire [       LAYERS-1:0] defect_col;
  wire [       LAYERS-1:0] up_full_col;
  wire [       LAYERS-1:0] layer_write;
  wire [       LAYERS-1:0] r1_select;
  wire [       GROUPS-1:0] group_select;

  wire [       WORD_W-1:0] write_word;
  wire                     s1_write;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      assign group_select[group] = r1_layer_reg[LAYER_W-1:LANE_W] == group;
    end
  endgenerate

  genvar layer;
  generate
    for (layer = 0; layer < LAYERS; layer = layer + 1) begin : g_layer
      localparam integer LANE = layer % LANES;

      wire              layer_clk;
      reg  [WORD_W-1:0] word_reg;

      kuf_clock_gate u_gate (
          .clk        (clk),
          .enable     (layer_write[layer]),
          .test_enable(scan_en),
          .gclk       (layer_clk)
      );

      always @(posedge layer_clk) begin
        word_reg <= write_word;
      end

      assign store_flat[layer*WORD_W+:WORD_W] = word_reg;
      assign busy_col[layer] = word_reg[`KUF_W_BUSY];
      assign parity_col[layer] = word_reg[`KUF_W_PARITY];
      assign defect_col[layer] = word_reg[`KUF_W_DEFECT];
      assign up_full_col[layer] = word_reg[UP_FULL];
      assign r1_select[layer] = group_select[layer/LANES] &&
          (r1_layer_reg[LANE_W-1:0] == LANE[LANE_W-1:0]);
      assign layer_write[layer] = s1_write && r1_select[layer];
    end
  endgenerate

  // Stage 0: pick one job
  wire                   growing;
  wire                   scan_turn;
  wire                   scan_waiting;
  wire                   search_found;
  wire                   min_found;
  wire [    LAYER_W-1:0] min_layer_next;
  wire [    LAYER_W-1:0] last_layer;
  wire [      LINKS-1:0] spatial_edge;
  wire [      LINKS-1:0] spatial_boundary;
  // Read by the tile checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   outputs_free;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      LINKS-1:0] link_take;
  wire                   push_up_take;
  wire                   push_down_take;
  wire                   s0_valid;
  wire [            1:0] s0_source;
  wire [    LAYER_W-1:0] s0_layer;
  wire [            1:0] s0_kind;
  wire [       ID_W-1:0] s0_root;
  wire [   GROWTH_W-1:0] s0_need;
  wire [            2:0] s0_port;

  kuf_tile_select #(
      .LAYERS(LAYERS)
  ) u_select (
      .phase            (phase_reg),
      .probe_turn       (probe_turn_reg),
      .scan_pending     (scan_pending_reg),
      .min_mode         (min_mode),
      .cfg_layers       (cfg_layers),
      .cfg_commit_layers(cfg_commit_layers),
      .cfg_weights      (cfg_weights),
      .busy_col         (busy_col),
      .parity_col       (parity_col),
      .contact_pass     (contact_pass_reg),
      .defect_col       (defect_col),
      .r1_valid         (r1_valid_reg),
      .r1_source        (r1_source_reg),
      .load_valid       (load_valid),
      .load_layer       (load_layer),
      .load_defect      (load_defect),
      .load_erasure     (load_erasure),
      .load_time_erasure(load_time_erasure),
      .acc_valid        (acc_valid),
      .acc_op           (acc_op),
      .acc_layer        (acc_layer),
      .acc_row_north    (acc_row_north),
      .acc_row_own      (acc_row_own),
      .acc_row_south    (acc_row_south),
      .acc_slot_west    (acc_slot_west),
      .acc_slot_own     (acc_slot_own),
      .acc_slot_east    (acc_slot_east),
      .li_req           (li_req),
      .li_data          (li_data),
      .li_ack           (li_ack_reg),
      .lo_req           (lo_req_reg),
      .lo_ack           (lo_ack),
      .push_up          (push_up_reg),
      .push_down        (push_down_reg),
      .tok_valid        (tok_valid_reg),
      .msg_layer        (msg_layer_reg),
      .msg_kind         (msg_kind_reg),
      .msg_root         (msg_root_reg),
      .msg_growth       (msg_growth_reg),
      .growing          (growing),
      .scan_turn        (scan_turn),
      .scan_waiting     (scan_waiting),
      .search_found     (search_found),
      .min_found        (min_found),
      .min_layer        (min_layer_next),
      .last_layer       (last_layer),
      .outputs_free     (outputs_free),
      .link_take        (link_take),
      .push_up_take     (push_up_take),
      .push_down_take   (push_down_take),
      .s0_valid         (s0_valid),
      .s0_source        (s0_source),
      .s0_layer         (s0_layer),
      .s0_kind          (s0_kind),
      .s0_root          (s0_root),
      .s0_need          (s0_need),
      .s0_port          (s0_port)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= s0_valid;
    end
  end

  always @(posedge clk) begin
    r1_source_reg <= s0_source;
    r1_layer_reg  <= s0_layer;
    r1_kind_reg   <= s0_kind;
    r1_root_reg   <= s0_root;
    r1_need_reg   <= s0_need;
    r1_port_reg   <= s0_port;
  end

  // Stage 1: read, update and write back one layer
  // Read by the tile checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      LINKS-1:0] spatial_neighbour;
  wire [     WORD_W-1:0] word;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      PORTS-1:0] send;
  wire                   token;
  wire                   send_kind;
  wire [       ID_W-1:0] root_next;
  wire                   target_read;
  wire [WORD_W-FLAGS_LSB-1:0] resp_flags_next;
  wire                   resp_down_full_next;
  wire [      PORTS-1:0] resp_far_visited_next;
  wire [            1:0] resp_time_edge_next;
  wire                   resp_up_boundary_next;

  kuf_tile_update #(
      .LAYERS(LAYERS),
      .TILES (TILES)
  ) u_update (
      .store_flat       (store_flat),
      .busy_col         (busy_col),
      .up_full_col      (up_full_col),
      .group_select     (group_select),
      .r1_valid         (r1_valid_reg),
      .r1_source        (r1_source_reg),
      .r1_layer         (r1_layer_reg),
      .r1_kind          (r1_kind_reg),
      .r1_root          (r1_root_reg),
      .r1_need          (r1_need_reg),
      .r1_port          (r1_port_reg),
      .last_layer       (last_layer),
      .cfg_final        (cfg_final),
      .cfg_time_edges   (cfg_time_edges),
      .cfg_time_weight  (cfg_weights[`KUF_CLASS_TIME*`KUF_WEIGHT_W+:`KUF_WEIGHT_W]),
      .id_base          (id_base),
      .row_code         (row_code),
      .row_north        (row_north),
      .row_south        (row_south),
      .column_code      (column_code),
      .column_west      (column_west),
      .column_east      (column_east),
      .spatial_edge     (spatial_edge),
      .spatial_boundary (spatial_boundary),
      .spatial_neighbour(spatial_neighbour),
      .word             (word),
      .s1_write         (s1_write),
      .write_word       (write_word),
      .send             (send),
      .token            (token),
      .send_kind        (send_kind),
      .root_next        (root_next),
      .target_read      (target_read),
      .resp_flags       (resp_flags_next),
      .resp_down_full   (resp_down_full_next),
      .resp_far_visited (resp_far_visited_next),
      .resp_time_edge   (resp_time_edge_next),
      .resp_up_boundary (resp_up_boundary_next)
  );

  // Phase
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= PHASE_IDLE;
    end else if (cmd_valid) begin
      case (cmd_code)
        `KUF_CMD_MERGE: phase_reg <= PHASE_MERGE;
        `KUF_CMD_GROW: phase_reg <= PHASE_GROW;
        `KUF_CMD_LOAD, `KUF_CMD_PEEL: phase_reg <= PHASE_IDLE;
        default: phase_reg <= phase_reg;
      endcase
    end
  end

  // Link handshakes, time pushes and token
  always @(posedge clk) begin
    if (!rst_n) begin
      lo_req_reg <= {LINKS{1'b0}};
      li_ack_reg <= {LINKS{1'b0}};
      push_up_reg <= 1'b0;
      push_down_reg <= 1'b0;
      tok_valid_reg <= 1'b0;
    end else begin
      lo_req_reg <= (lo_req_reg & ~lo_ack) | send[LINKS-1:0];
      li_ack_reg <= link_take | (li_ack_reg & li_req);
      push_up_reg <= (push_up_reg && !push_up_take) || send[`KUF_PORT_UP];
      push_down_reg <= (push_down_reg && !push_down_take) || send[`KUF_PORT_DOWN];
      tok_valid_reg <= (tok_valid_reg && !tok_ready) || token;
    end
  end

  // The message register is loaded by scans, and by reads of the tile's own
  // word, whose root and growth it then holds for the response. Reads come
  // from the peeling engine only, while no message or token is pending.
  wire message_clk;

  kuf_clock_gate u_message_gate (
      .clk        (clk),
      .enable     ((r1_valid_reg && (r1_source_reg == SOURCE_SCAN)) || target_read),
      .test_enable(scan_en),
      .gclk       (message_clk)
  );

  always @(posedge message_clk) begin
    msg_layer_reg <= r1_layer_reg;
    msg_kind_reg <= send_kind;
    msg_root_reg <= root_next;
    msg_growth_reg <= word[`KUF_W_GROWTH_MSB:`KUF_W_GROWTH_LSB];
  end

  genvar port;
  generate
    for (port = 0; port < LINKS; port = port + 1) begin : g_port
      assign lo_data[port*MSG_W+:MSG_W] = {
        msg_growth_reg, msg_root_reg, msg_kind_reg, msg_layer_reg
      };
    end
  endgenerate

  // Access response. The valid bit is held low in reset, so a read caught in
  // the pipeline at the reset edge leaves no response behind.
  always @(posedge clk) begin
    resp_valid_reg <= rst_n && target_read;
    resp_flags_reg <= resp_flags_next;
    resp_down_full_reg <= resp_down_full_next;
    resp_far_visited_reg <= resp_far_visited_next;
    resp_time_edge_reg <= resp_time_edge_next;
    resp_up_boundary_reg <= resp_up_boundary_next;
  end

  wire [LINKS-1:0] resp_spatial_edge = spatial_edge & {LINKS{resp_valid_reg}};
  wire [LINKS-1:0] resp_spatial_boundary = spatial_boundary & {LINKS{resp_valid_reg}};

  // Completion flags. The write of the last job becomes visible to the scan
  // one cycle after it leaves the pipeline, which r1_done_reg covers.
  wire active_next = r1_valid_reg || r1_done_reg || scan_waiting || |lo_req_reg || |lo_ack ||
      |li_ack_reg || |li_req || push_up_reg || push_down_reg || tok_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      probe_turn_reg <= 1'b0;
      scan_pending_reg <= 1'b0;
      r1_done_reg <= 1'b0;
      min_valid_reg <= 1'b0;
      cpl_active_reg <= 1'b0;
      cpl_odd_reg <= 1'b0;
    end else begin
      probe_turn_reg <= !cmd_valid && scan_turn;
      scan_pending_reg <= growing && scan_waiting;
      r1_done_reg <= r1_valid_reg;
      min_valid_reg <= min_found && !growing;
      cpl_active_reg <= active_next;
      if (!growing) begin
        cpl_odd_reg <= 1'b0;
      end else if (!scan_turn) begin
        cpl_odd_reg <= search_found;
      end
    end
  end

  // Min-tree leaf
  always @(posedge clk) begin
    min_layer_reg <= min_layer_next;
  end

  // Load beats between PEEL and the next LOAD are contact jobs
  always @(posedge clk) begin
    if (!rst_n) begin
      contact_pass_reg <= 1'b0;
    end else if (cmd_valid && (cmd_code == `KUF_CMD_PEEL)) begin
      contact_pass_reg <= 1'b1;
    end else if (cmd_valid && (cmd_code == `KUF_CMD_LOAD)) begin
      contact_pass_reg <= 1'b0;
    end
  end

  assign lo_req = lo_req_reg;
  assign li_ack = li_ack_reg;
  assign resp_valid = resp_valid_reg;
  assign resp_word = {
    resp_flags_reg, msg_growth_reg & {GROWTH_W{resp_valid_reg}}, msg_root_reg & {ID_W{resp_valid_reg}}
  };
  assign resp_down_full = resp_down_full_reg;
  assign resp_far_visited = resp_far_visited_reg;
  assign resp_role_edge = {resp_time_edge_reg, resp_spatial_edge};
  assign resp_role_boundary = {1'b0, resp_up_boundary_reg, resp_spatial_boundary};
  assign min_valid = min_valid_reg;
  assign min_layer = min_layer_reg;
  assign tok_valid = tok_valid_reg;
  assign tok_root = msg_root_reg;
  assign cpl_active = cpl_active_reg;
  assign cpl_odd = cpl_odd_reg;

endmodule
