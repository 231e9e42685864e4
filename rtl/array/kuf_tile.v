`include "kuf_defs.vh"

// Vertex tile: one stabilizer of the array with every layer of the window.
// Each cycle a two-stage pipeline picks one job (load, access, incoming
// message, time push or scan), registers it, then reads, updates and writes
// back the addressed layer word in a single stage, so back-to-back updates of
// one layer always see each other. Scans start a layer only when every output
// register is free, so the pipeline never waits on a neighbour.
module kuf_tile #(
    parameter ROW    = 0,
    parameter SLOT   = 0,
    parameter ROWS   = `KUF_ROWS,
    parameter SLOTS  = `KUF_SLOTS,
    parameter LAYERS = `KUF_LAYERS
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [          `KUF_DIST_W-1:0] cfg_distance,
    input  wire [         `KUF_LAYER_W-1:0] cfg_layers,
    input  wire [         `KUF_LAYER_W-1:0] cfg_commit_layers,
    input  wire                             cfg_final,
    input  wire                             cfg_time_edges,
    input  wire                             cmd_valid,
    input  wire [           `KUF_CMD_W-1:0] cmd_code,
    input  wire                             load_valid,
    input  wire [         `KUF_LAYER_W-1:0] load_layer,
    input  wire                             load_defect,
    input  wire [           `KUF_LINKS-1:0] load_erasure,
    input  wire                             acc_valid,
    input  wire [        `KUF_ACC_OP_W-1:0] acc_op,
    input  wire [         `KUF_LAYER_W-1:0] acc_layer,
    input  wire [          `KUF_TILE_W-1:0] acc_tile,
    input  wire                             min_mode,
    output wire [           `KUF_LINKS-1:0] lo_req,
    output wire [`KUF_LINKS*`KUF_MSG_W-1:0] lo_data,
    input  wire [           `KUF_LINKS-1:0] lo_ack,
    input  wire [           `KUF_LINKS-1:0] li_req,
    input  wire [`KUF_LINKS*`KUF_MSG_W-1:0] li_data,
    output wire [           `KUF_LINKS-1:0] li_ack,
    output wire                             resp_valid,
    output wire [          `KUF_WORD_W-1:0] resp_word,
    output wire [           `KUF_PORTS-1:0] resp_far_half,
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

  // Layer read geometry
  localparam LANE_W = 2;
  localparam LANES = 1 << LANE_W;
  localparam GROUPS = (LAYERS + LANES - 1) / LANES;
  localparam READ_W = WORD_W + 4;

  // Tile position
  localparam TILES = ROWS * SLOTS;
  localparam TILE = ROW * SLOTS + SLOT;
  localparam EVEN = (ROW % 2 == 0) ? 1 : 0;
  localparam COLUMN = 2 * SLOT + 1 + EVEN;
  localparam [ID_W-1:0] ID_BASE = TILE + 1;
  localparam [ID_W-1:0] ID_STEP = TILES;

  localparam [1:0] SOURCE_LOAD = 2'd0;
  localparam [1:0] SOURCE_ACCESS = 2'd1;
  localparam [1:0] SOURCE_MESSAGE = 2'd2;
  localparam [1:0] SOURCE_SCAN = 2'd3;

  localparam [1:0] PHASE_IDLE = 2'd0;
  localparam [1:0] PHASE_MERGE = 2'd1;
  localparam [1:0] PHASE_ODD = 2'd2;
  localparam [1:0] PHASE_GROW = 2'd3;

  localparam [2:0] ACCESS_TARGET = 3'd7;

  // Port geometry
  function integer data_row;
    input integer port_index;
    begin
      data_row = ROW - 1 + port_index / 2;
    end
  endfunction

  function integer data_col;
    input integer port_index;
    begin
      data_col = COLUMN - 1 + port_index % 2;
    end
  endfunction

  function integer peer_row;
    input integer port_index;
    begin
      peer_row = ROW - 1 + 2 * (port_index / 2);
    end
  endfunction

  function integer peer_col;
    input integer port_index;
    begin
      peer_col = COLUMN - 1 + 2 * (port_index % 2);
    end
  endfunction

  function integer peer_slot;
    input integer port_index;
    begin
      peer_slot = SLOT - 1 + EVEN + port_index % 2;
    end
  endfunction

  function integer peer_exists;
    input integer port_index;
    begin
      peer_exists = ((peer_row(port_index) >= 0) && (peer_row(port_index) < ROWS) &&
                     (peer_slot(port_index) >= 0) && (peer_slot(port_index) < SLOTS)) ? 1 : 0;
    end
  endfunction

  function integer peer_tile;
    input integer port_index;
    begin
      peer_tile = (peer_exists(port_index) != 0) ?
          peer_row(port_index) * SLOTS + peer_slot(port_index) : 0;
    end
  endfunction

  function tile_in_code;
    input [`KUF_DIST_W-1:0] distance;
    integer limit;
    begin
      limit = {27'd0, distance};
      tile_in_code = (ROW <= limit) && (COLUMN <= limit - 1);
    end
  endfunction

  // Tiles outside the code keep every port_index off, including the time ports
  function [`KUF_ROLE_W-1:0] spatial_role;
    input integer port_index;
    input [`KUF_DIST_W-1:0] distance;
    integer limit;
    begin
      limit = {27'd0, distance};
      if (ROW > limit || COLUMN > limit - 1 || data_row(
              port_index
          ) < 0 || data_col(
              port_index
          ) < 0 || data_row(
              port_index
          ) >= limit || data_col(
              port_index
          ) >= limit) begin
        spatial_role = `KUF_ROLE_OFF;
      end else if (peer_row(
              port_index
          ) >= 0 && peer_row(
              port_index
          ) <= limit && peer_col(
              port_index
          ) >= 1 && peer_col(
              port_index
          ) <= limit - 1) begin
        spatial_role = `KUF_ROLE_NEIGHBOUR;
      end else begin
        spatial_role = `KUF_ROLE_BOUNDARY;
      end
    end
  endfunction

  // Own ID of a layer as shifted copies of the layer number, one per set bit of TILES
  function [ID_W-1:0] layer_id;
    input [LAYER_W-1:0] layer_number;
    integer position;
    begin
      layer_id = ID_BASE;
      for (position = 0; position < ID_W; position = position + 1) begin
        if (ID_STEP[position]) begin
          layer_id = layer_id + ({{(ID_W - LAYER_W) {1'b0}}, layer_number} << position);
        end
      end
    end
  endfunction

  function [LAYER_W-1:0] first_set;
    input [LAYERS-1:0] bits;
    integer position;
    begin
      first_set = {LAYER_W{1'b0}};
      for (position = LAYERS - 1; position >= 0; position = position - 1) begin
        if (bits[position]) begin
          first_set = position[LAYER_W-1:0];
        end
      end
    end
  endfunction

  // Registers
  reg  [              1:0] phase_reg;
  reg  [       LAYERS-1:0] busy_reg;

  reg                      r1_valid_reg;
  reg  [              1:0] r1_source_reg;
  reg  [      LAYER_W-1:0] r1_layer_reg;
  reg  [              1:0] r1_kind_reg;
  reg  [         ID_W-1:0] r1_root_reg;
  reg  [              2:0] r1_port_reg;

  reg  [        LINKS-1:0] lo_req_reg;
  reg  [        LINKS-1:0] li_ack_reg;
  reg                      push_up_reg;
  reg                      push_down_reg;
  reg                      tok_valid_reg;
  reg  [      LAYER_W-1:0] msg_layer_reg;
  reg  [  `KUF_KIND_W-1:0] msg_kind_reg;
  reg  [         ID_W-1:0] msg_root_reg;

  reg                      resp_valid_reg;
  reg  [       WORD_W-1:0] resp_word_reg;
  reg  [        PORTS-1:0] resp_far_half_reg;
  reg  [        PORTS-1:0] resp_far_visited_reg;
  reg  [        PORTS-1:0] resp_role_edge_reg;
  reg  [        PORTS-1:0] resp_role_boundary_reg;

  reg                      min_valid_reg;
  reg  [      LAYER_W-1:0] min_layer_reg;
  reg                      cpl_active_reg;
  reg                      cpl_odd_reg;
  reg                      probe_turn_reg;
  reg                      scan_pending_reg;
  reg                      r1_done_reg;

  // Layer store columns
  wire [LAYERS*WORD_W-1:0] store_flat;
  wire [       LAYERS-1:0] parity_col;
  wire [       LAYERS-1:0] defect_col;
  wire [       LAYERS-1:0] up_half_col;
  wire [       LAYERS-1:0] down_half_col;
  wire [       LAYERS-1:0] bhalf_col;
  wire [       LAYERS-1:0] layer_write;
  wire [       LAYERS-1:0] r1_select;
  wire [       GROUPS-1:0] group_select;

  reg  [       WORD_W-1:0] write_word;
  reg                      s1_write;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      assign group_select[group] = r1_layer_reg[LAYER_W-1:LANE_W] == group;
    end
  endgenerate

  genvar layer;
  generate
    for (layer = 0; layer < LAYERS; layer = layer + 1) begin : g_layer
      wire                    layer_clk;
      reg  [`KUF_W_ERASURE:0] low_reg;
      reg                     bhalf_reg;

      kuf_clock_gate u_gate (
          .clk        (clk),
          .enable     (layer_write[layer]),
          .test_enable(1'b0),
          .gclk       (layer_clk)
      );

      always @(posedge layer_clk) begin
        low_reg   <= write_word[`KUF_W_ERASURE:0];
        bhalf_reg <= write_word[`KUF_W_BHALF];
      end

      assign store_flat[layer*WORD_W+:WORD_W] = {bhalf_reg, busy_reg[layer], low_reg};
      assign parity_col[layer] = low_reg[`KUF_W_PARITY];
      assign defect_col[layer] = low_reg[`KUF_W_DEFECT];
      assign up_half_col[layer] = low_reg[`KUF_W_HALF_LSB+`KUF_PORT_UP];
      assign down_half_col[layer] = low_reg[`KUF_W_HALF_LSB+`KUF_PORT_DOWN];
      assign bhalf_col[layer] = bhalf_reg;
      localparam integer LANE = layer % LANES;

      assign r1_select[layer] = group_select[layer/LANES] && (r1_layer_reg[LANE_W-1:0] == LANE[LANE_W-1:0]);
      assign layer_write[layer] = s1_write && r1_select[layer];
    end
  endgenerate

  // Spatial roles and neighbour requests
  wire             in_code = tile_in_code(cfg_distance);
  wire [LINKS-1:0] spatial_edge;
  wire [LINKS-1:0] spatial_boundary;
  wire [LINKS-1:0] spatial_neighbour;
  wire [LINKS-1:0] access_neighbour;
  wire             access_read = (acc_op == `KUF_ACC_READ) || (acc_op == `KUF_ACC_READ_MARK);

  genvar port;
  generate
    for (port = 0; port < LINKS; port = port + 1) begin : g_port
      wire [`KUF_ROLE_W-1:0] role = spatial_role(port, cfg_distance);
      assign spatial_edge[port] = role != `KUF_ROLE_OFF;
      assign spatial_boundary[port] = role == `KUF_ROLE_BOUNDARY;
      assign spatial_neighbour[port] = role == `KUF_ROLE_NEIGHBOUR;
      if (peer_exists(port) != 0) begin : g_peer
        localparam integer PEER = peer_tile(port);
        assign access_neighbour[port] = access_read && (acc_tile == PEER[`KUF_TILE_W-1:0]);
      end else begin : g_no_peer
        assign access_neighbour[port] = 1'b0;
      end
      assign lo_data[port*MSG_W+:MSG_W] = {1'b1, msg_root_reg, msg_kind_reg, msg_layer_reg};
    end
  endgenerate

  // One first-set search serves the scan and a probe in turn. While growing
  // the two alternate every cycle, and between growth phases the probe runs
  // every cycle for the min leaf. The growth probe looks for parity on idle
  // vertices, which is every parity bit once the tile is quiet, and that is
  // when the window manager samples the odd flag. Layers at or above
  // cfg_layers are never loaded, so a hit counts only below its limit.
  wire growing = phase_reg != PHASE_IDLE;
  wire scan_turn = growing && !probe_turn_reg;
  wire busy_list = scan_turn && (phase_reg != PHASE_GROW);
  wire parity_list = growing && !busy_list;
  wire bhalf_list = !growing && min_mode;
  wire defect_list = !growing && !min_mode;
  wire [ LAYERS-1:0] idle_bits = ({LAYERS{parity_list}} & parity_col) |
      ({LAYERS{bhalf_list}} & bhalf_col) | ({LAYERS{defect_list}} & defect_col);
  wire [LAYERS-1:0] search_bits = busy_list ? busy_reg : (idle_bits & ~busy_reg);
  wire [LAYER_W-1:0] search_layer = first_set(search_bits);
  wire [LAYER_W-1:0] search_limit = (growing || min_mode) ? cfg_layers : cfg_commit_layers;
  wire search_found = (|search_bits) && (search_layer < search_limit);
  wire [LAYER_W-1:0] scan_layer = search_layer;
  wire scan_found = scan_turn && search_found;
  wire outputs_free = ~|lo_req_reg && ~|lo_ack && !push_up_reg && !push_down_reg && !tok_valid_reg;
  wire scan_in_flight = r1_valid_reg && (r1_source_reg == SOURCE_SCAN);
  wire scan_ready = scan_found && outputs_free && !scan_in_flight;
  wire scan_waiting = scan_turn ? search_found : scan_pending_reg;

  // Stage 0: pick one job
  wire access_target = acc_tile == TILE;
  wire access_take = acc_valid && (acc_layer < LAYERS) && (access_target || (|access_neighbour));
  wire [LINKS-1:0] link_pending = li_req & ~li_ack_reg;

  // Source selects, highest priority first
  wire take_load = load_valid;
  wire take_access = !take_load && access_take;
  wire take_up = !take_load && !access_take && push_up_reg;
  wire take_down = !take_load && !access_take && !push_up_reg && push_down_reg;
  wire link_turn = !take_load && !access_take && !push_up_reg && !push_down_reg;
  wire [  LINKS-1:0] link_first = link_pending & ~{link_pending[LINKS-2:0], 1'b0} &
      ~{link_pending[LINKS-3:0], 2'b00} & ~{link_pending[0], 3'b000};
  wire [LINKS-1:0] link_take = link_turn ? link_first : {LINKS{1'b0}};
  wire take_link = |link_take;
  wire take_scan = link_turn && !(|link_pending) && scan_ready;
  wire push_up_take = take_up;
  wire push_down_take = take_down;
  wire take_push = take_up || take_down;

  reg [LAYER_W-1:0] link_layer;
  reg [`KUF_KIND_W-1:0] link_kind;
  reg [ID_W-1:0] link_root;
  reg [2:0] access_port;
  integer pick;

  always @* begin
    link_layer = {LAYER_W{1'b0}};
    link_kind  = {`KUF_KIND_W{1'b0}};
    link_root  = {ID_W{1'b0}};
    for (pick = 0; pick < LINKS; pick = pick + 1) begin
      link_layer = link_layer |
          (li_data[pick*MSG_W+`KUF_M_LAYER_LSB+:LAYER_W] & {LAYER_W{link_take[pick]}});
      link_kind = link_kind |
          (li_data[pick*MSG_W+`KUF_M_KIND_LSB+:`KUF_KIND_W] & {`KUF_KIND_W{link_take[pick]}});
      link_root = link_root | (li_data[pick*MSG_W+`KUF_M_ROOT_LSB+:ID_W] & {ID_W{link_take[pick]}});
    end
    access_port = ACCESS_TARGET;
    if (!access_target) begin
      access_port = {
        1'b0, access_neighbour[3] | access_neighbour[2], access_neighbour[3] | access_neighbour[1]
      };
    end
  end

  wire [LAYER_W-1:0] push_layer = take_up ? msg_layer_reg + 1'b1 : msg_layer_reg - 1'b1;
  wire s0_valid = take_load || take_access || take_push || take_link || take_scan;
  wire [        1:0] s0_source = take_load ? SOURCE_LOAD : take_access ? SOURCE_ACCESS :
      (take_push || take_link) ? SOURCE_MESSAGE : SOURCE_SCAN;
  wire [LAYER_W-1:0] s0_layer = ({LAYER_W{take_load}} & load_layer) |
      ({LAYER_W{take_access}} & acc_layer) | ({LAYER_W{take_push}} & push_layer) | link_layer |
      ({LAYER_W{take_scan}} & scan_layer);
  wire [        1:0] s0_kind = ({2{take_access}} & acc_op) | ({2{take_push}} & msg_kind_reg) |
      link_kind | ({2{take_scan}} & phase_reg);
  wire [   ID_W-1:0] s0_root = ({ID_W{take_load}} & {{(ID_W - LINKS - 1) {1'b0}}, load_erasure, load_defect}) |
      ({ID_W{take_push}} & msg_root_reg) | link_root;
  wire [        2:0] s0_port = ({3{take_access}} & access_port) |
      ({3{take_up}} & `KUF_PORT_DOWN) | ({3{take_down}} & `KUF_PORT_UP) |
      {1'b0, link_take[3] | link_take[2], link_take[3] | link_take[1]};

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
    r1_port_reg   <= s0_port;
  end

  // Stage 1: read, update and write back one layer
  //
  // We read in two steps, a one-hot pick among groups of four layers and
  // then a 4:1 pick on the low layer bits, because that maps to fewer cells
  // than one pick over every layer. The far ends of the time edges ride
  // along as four extra bits taken from the layers above and below.
  wire    [      LAYERS+1:0] busy_pad = {1'b0, busy_reg, 1'b0};
  wire    [      LAYERS+1:0] up_half_pad = {1'b0, up_half_col, 1'b0};
  wire    [      LAYERS+1:0] down_half_pad = {1'b0, down_half_col, 1'b0};
  reg     [LANES*READ_W-1:0] read_lanes;
  reg     [      READ_W-1:0] read_word;
  reg     [      WORD_W-1:0] word;
  integer                    column;

  always @* begin
    read_lanes = {(LANES * READ_W) {1'b0}};
    for (column = 0; column < LAYERS; column = column + 1) begin
      read_lanes[(column%LANES)*READ_W+:READ_W] = read_lanes[(column%LANES)*READ_W+:READ_W] | ({
        busy_pad[column],
        busy_pad[column+2],
        up_half_pad[column],
        down_half_pad[column+2],
        store_flat[column*WORD_W+:WORD_W]
      } & {READ_W{group_select[column/LANES]}});
    end
    read_word = read_lanes[r1_layer_reg[LANE_W-1:0]*READ_W+:READ_W];
    word = read_word[WORD_W-1:0];
  end
  wire [       ID_W-1:0] word_root = word[`KUF_W_ROOT_MSB:`KUF_W_ROOT_LSB];
  wire [      PORTS-1:0] word_half = word[`KUF_W_HALF_MSB:`KUF_W_HALF_LSB];
  wire                   word_defect = word[`KUF_W_DEFECT];
  wire                   word_parity = word[`KUF_W_PARITY];
  wire                   word_erasure = word[`KUF_W_ERASURE];
  wire                   word_busy = word[`KUF_W_BUSY];
  wire                   word_bhalf = word[`KUF_W_BHALF];

  wire [       ID_W-1:0] own_id = layer_id(r1_layer_reg);
  wire                   is_root = word_root == own_id;

  // Time roles of the addressed layer
  wire                   time_on = cfg_time_edges && in_code;
  wire                   top_layer = {1'b0, r1_layer_reg} + 1'b1 == {1'b0, cfg_layers};
  wire                   up_edge = time_on && !(top_layer && cfg_final);
  wire                   up_boundary = time_on && top_layer && !cfg_final;
  wire                   down_edge = time_on && (r1_layer_reg != {LAYER_W{1'b0}});
  wire [      PORTS-1:0] role_edge = {down_edge, up_edge, spatial_edge};
  wire [      PORTS-1:0] role_boundary = {1'b0, up_boundary, spatial_boundary};
  wire [      PORTS-1:0] role_neighbour = {down_edge, up_edge && !up_boundary, spatial_neighbour};

  // Far ends of the time edges
  wire                   far_down_busy = read_word[WORD_W+3];
  wire                   far_up_busy = read_word[WORD_W+2];
  wire                   far_down_half = read_word[WORD_W+1];
  wire                   far_up_half = read_word[WORD_W];

  reg  [       ID_W-1:0] root_next;
  reg  [      PORTS-1:0] half_next;
  reg                    defect_next;
  reg                    parity_next;
  reg                    erasure_next;
  reg                    busy_next;
  reg                    bhalf_next;
  reg  [      PORTS-1:0] send;
  reg                    token;
  reg  [`KUF_KIND_W-1:0] send_kind;
  reg                    port_half;
  reg  [      PORTS-1:0] grow_own;
  reg  [      PORTS-1:0] grow_far;
  reg  [      LINKS-1:0] load_erased;

  always @* begin
    root_next = word_root;
    half_next = word_half;
    defect_next = word_defect;
    parity_next = word_parity;
    erasure_next = word_erasure;
    busy_next = word_busy;
    bhalf_next = word_bhalf;
    send = {PORTS{1'b0}};
    token = 1'b0;
    send_kind = `KUF_KIND_ROOT;
    s1_write = 1'b0;
    port_half = (r1_port_reg < PORTS) ? word_half[r1_port_reg] : 1'b0;
    grow_own = {PORTS{1'b0}};
    grow_far = {PORTS{1'b0}};
    load_erased = r1_root_reg[LINKS:1] & spatial_edge;

    case (r1_source_reg)
      SOURCE_LOAD: begin
        s1_write = 1'b1;
        root_next = own_id;
        half_next = {2'b00, load_erased};
        defect_next = r1_root_reg[0];
        parity_next = r1_root_reg[0];
        erasure_next = |load_erased;
        busy_next = |load_erased;
        bhalf_next = |(load_erased & spatial_boundary);
      end

      SOURCE_ACCESS: begin
        if (r1_port_reg == ACCESS_TARGET) begin
          case (r1_kind_reg)
            `KUF_ACC_MARK, `KUF_ACC_READ_MARK: begin
              s1_write  = 1'b1;
              busy_next = 1'b1;
            end
            `KUF_ACC_TOGGLE_PAR: begin
              s1_write = 1'b1;
              parity_next = !word_parity;
              // A toggle on a vertex that lost its root role is passed on by the merge scan
              busy_next = word_busy || !is_root;
            end
            default: s1_write = 1'b0;
          endcase
        end
      end

      SOURCE_MESSAGE: begin
        s1_write = 1'b1;
        case (r1_kind_reg)
          `KUF_KIND_ROOT: begin
            if (port_half) begin
              if (r1_root_reg < word_root) begin
                root_next = r1_root_reg;
                busy_next = 1'b1;
              end else if (r1_root_reg != word_root) begin
                busy_next = 1'b1;
              end
            end
          end
          `KUF_KIND_GROW: begin
            if (r1_port_reg < PORTS) half_next[r1_port_reg] = 1'b1;
            // An odd receiver that has not grown yet must stay on the GROW list
            busy_next = word_busy || !word_parity;
          end
          `KUF_KIND_ODD: begin
            if (port_half && !word_parity) begin
              parity_next = 1'b1;
              busy_next   = 1'b1;
            end
          end
          default: s1_write = 1'b0;
        endcase
      end

      default: begin
        s1_write = 1'b1;
        case (r1_kind_reg)
          PHASE_MERGE: begin
            if (word_bhalf && |(word_half & role_boundary)) begin
              root_next = {ID_W{1'b0}};
            end
            if (word_parity && (root_next != own_id)) begin
              parity_next = 1'b0;
              token = root_next != {ID_W{1'b0}};
            end
            send = word_half & role_neighbour;
            send_kind = `KUF_KIND_ROOT;
            busy_next = 1'b0;
          end
          PHASE_ODD: begin
            send = word_parity ? (word_half & role_neighbour) : {PORTS{1'b0}};
            send_kind = `KUF_KIND_ODD;
            busy_next = 1'b0;
          end
          PHASE_GROW: begin
            grow_own = word_parity ? (role_edge & ~word_half) : {PORTS{1'b0}};
            grow_far = word_parity ? (role_edge & word_half) : {PORTS{1'b0}};
            half_next = word_half | grow_own;
            bhalf_next = word_bhalf || |(grow_far & role_boundary);
            send = grow_far & role_neighbour;
            send_kind = `KUF_KIND_GROW;
            parity_next = word_parity && is_root;
            busy_next = 1'b1;
          end
          default: s1_write = 1'b0;
        endcase
      end
    endcase

    if (!r1_valid_reg) begin
      s1_write = 1'b0;
      send = {PORTS{1'b0}};
      token = 1'b0;
    end

    write_word = {
      bhalf_next, busy_next, erasure_next, parity_next, defect_next, half_next, root_next
    };
  end

  // Busy column, also written whole by the ODD and PEEL commands
  wire odd_command = cmd_valid && (cmd_code == `KUF_CMD_ODD);
  wire peel_command = cmd_valid && (cmd_code == `KUF_CMD_PEEL);

  wire column_keep = !odd_command && !peel_command;

  // A layer write never meets an ODD or PEEL command, since those arrive with
  // stage 1 empty (the tile checker asserts it), so neither takes priority.
  always @(posedge clk) begin
    busy_reg <= (layer_write & {LAYERS{write_word[`KUF_W_BUSY]}}) | (~layer_write &
        ((parity_col & {LAYERS{odd_command}}) | (busy_reg & {LAYERS{column_keep}})));
  end

  // Phase
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= PHASE_IDLE;
    end else if (cmd_valid) begin
      case (cmd_code)
        `KUF_CMD_MERGE: phase_reg <= PHASE_MERGE;
        `KUF_CMD_ODD: phase_reg <= PHASE_ODD;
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

  // The message register is loaded by scans only, through its own clock gate
  wire message_clk;

  kuf_clock_gate u_message_gate (
      .clk        (clk),
      .enable     (r1_valid_reg && (r1_source_reg == SOURCE_SCAN)),
      .test_enable(1'b0),
      .gclk       (message_clk)
  );

  always @(posedge message_clk) begin
    msg_layer_reg <= r1_layer_reg;
    msg_kind_reg  <= send_kind;
    msg_root_reg  <= root_next;
  end

  // Access response
  wire access_read_done = r1_valid_reg && (r1_source_reg == SOURCE_ACCESS) &&
      ((r1_kind_reg == `KUF_ACC_READ) || (r1_kind_reg == `KUF_ACC_READ_MARK));
  wire target_read = access_read_done && (r1_port_reg == ACCESS_TARGET);
  wire [LINKS-1:0] facing;

  generate
    for (port = 0; port < LINKS; port = port + 1) begin : g_facing
      assign facing[LINKS-1-port] = access_read_done && (r1_port_reg == port) &&
          spatial_neighbour[port];
    end
  endgenerate

  always @(posedge clk) begin
    resp_valid_reg <= target_read;
    resp_word_reg <= target_read ? word : {WORD_W{1'b0}};
    resp_role_edge_reg <= target_read ? role_edge : {PORTS{1'b0}};
    resp_role_boundary_reg <= target_read ? role_boundary : {PORTS{1'b0}};
    if (target_read) begin
      resp_far_half_reg <= {
        role_neighbour[`KUF_PORT_DOWN] && far_down_half,
        (role_neighbour[`KUF_PORT_UP] && far_up_half) || (up_boundary && word_bhalf),
        spatial_boundary & {LINKS{word_bhalf}}
      };
      resp_far_visited_reg <= {
        role_neighbour[`KUF_PORT_DOWN] && far_down_busy,
        role_neighbour[`KUF_PORT_UP] && far_up_busy,
        {LINKS{1'b0}}
      };
    end else begin
      resp_far_half_reg <= {2'b00, facing & {LINKS{port_half}}};
      resp_far_visited_reg <= {2'b00, facing & {LINKS{word_busy}}};
    end
  end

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
      min_valid_reg <= search_found && !growing;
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
    min_layer_reg <= search_layer;
  end

  assign lo_req = lo_req_reg;
  assign li_ack = li_ack_reg;
  assign resp_valid = resp_valid_reg;
  assign resp_word = resp_word_reg;
  assign resp_far_half = resp_far_half_reg;
  assign resp_far_visited = resp_far_visited_reg;
  assign resp_role_edge = resp_role_edge_reg;
  assign resp_role_boundary = resp_role_boundary_reg;
  assign min_valid = min_valid_reg;
  assign min_layer = min_layer_reg;
  assign tok_valid = tok_valid_reg;
  assign tok_root = msg_root_reg;
  assign cpl_active = cpl_active_reg;
  assign cpl_odd = cpl_odd_reg;

endmodule
