`include "kuf_defs.vh"

// Stage 1 of the vertex tile: reads the layer word addressed by the stage 1
// register, applies the job to it and returns the word to write back, the
// messages, token and access response it gives rise to. An edge is full once
// the growth counts of its ends reach the weight of its class. Stage 0 has
// taken the sender's growth off the weight, so one compare decides it beside
// the root compare. Port roles come in from the per-row and per-column decode
// of the array, so the same logic serves every tile position.
module kuf_tile_update #(
    parameter LAYERS = `KUF_LAYERS,
    parameter TILES  = `KUF_TILES
) (
    input  wire [      LAYERS*`KUF_WORD_W-1:0] store_flat,
    input  wire [                  LAYERS-1:0] busy_col,
    input  wire [                  LAYERS-1:0] up_full_col,
    input  wire [            (LAYERS+3)/4-1:0] group_select,
    input  wire                                r1_valid,
    input  wire [                         1:0] r1_source,
    input  wire [            `KUF_LAYER_W-1:0] r1_layer,
    input  wire [                         1:0] r1_kind,
    input  wire [               `KUF_ID_W-1:0] r1_root,
    input  wire [           `KUF_GROWTH_W-1:0] r1_need,
    input  wire [                         2:0] r1_port,
    input  wire [            `KUF_LAYER_W-1:0] last_layer,
    input  wire                                cfg_final,
    input  wire                                cfg_time_edges,
    input  wire [           `KUF_WEIGHT_W-1:0] cfg_time_weight,
    input  wire [             `KUF_TILE_W-1:0] id_base,
    input  wire                                row_code,
    input  wire                                row_north,
    input  wire                                row_south,
    input  wire                                column_code,
    input  wire                                column_west,
    input  wire                                column_east,
    output wire [              `KUF_LINKS-1:0] spatial_edge,
    output wire [              `KUF_LINKS-1:0] spatial_boundary,
    output wire [              `KUF_LINKS-1:0] spatial_neighbour,
    output wire [             `KUF_WORD_W-1:0] word,
    output reg                                 s1_write,
    output reg  [             `KUF_WORD_W-1:0] write_word,
    output reg  [              `KUF_PORTS-1:0] send,
    output reg                                 token,
    output reg                                 send_kind,
    output reg  [               `KUF_ID_W-1:0] root_next,
    output wire                                target_read,
    output wire [`KUF_WORD_W-`KUF_W_FULL_LSB-1:0] resp_flags,
    output wire                                resp_down_full,
    output wire [              `KUF_PORTS-1:0] resp_far_visited,
    output wire [                         1:0] resp_time_edge,
    output wire                                resp_up_boundary
);

  localparam WORD_W = `KUF_WORD_W;
  localparam LAYER_W = `KUF_LAYER_W;
  localparam ID_W = `KUF_ID_W;
  localparam LINKS = `KUF_LINKS;
  localparam PORTS = `KUF_PORTS;
  localparam FULL_W = `KUF_FULL_W;
  localparam GROWTH_W = `KUF_GROWTH_W;

  // Layer read geometry
  localparam LANE_W = 2;
  localparam LANES = 1 << LANE_W;

  localparam [1:0] SOURCE_LOAD = 2'd0;
  localparam [1:0] SOURCE_ACCESS = 2'd1;
  localparam [1:0] SOURCE_MESSAGE = 2'd2;

  localparam [1:0] PHASE_MERGE = 2'd1;
  localparam [1:0] PHASE_GROW = 2'd3;

  localparam [2:0] ACCESS_TARGET = 3'd7;
  localparam [ID_W-1:0] ID_STEP = TILES[ID_W-1:0];

  // Own ID of a layer as shifted copies of the layer number, one per set bit of TILES
  function [ID_W-1:0] layer_id;
    input [`KUF_TILE_W-1:0] base;
    input [LAYER_W-1:0] layer_number;
    integer position;
    begin
      layer_id = {{(ID_W - `KUF_TILE_W) {1'b0}}, base};
      for (position = 0; position < ID_W; position = position + 1) begin
        if (ID_STEP[position]) begin
          layer_id = layer_id + ({{(ID_W - LAYER_W) {1'b0}}, layer_number} << position);
        end
      end
    end
  endfunction

  // Layer read
  //
  // We read in two steps, a one-hot pick among groups of four layers and
  // then a 4:1 pick on the low layer bits, because that maps to fewer cells
  // than one pick over every layer. The busy marks of both time neighbours
  // and the up full bit of the layer below come from the neighbouring lanes
  // of the same group, and only across a group edge from a one-bit pick of
  // their own.
  localparam GROUPS = (LAYERS + LANES - 1) / LANES;

  reg     [LANES*WORD_W-1:0] read_lanes;
  reg     [      WORD_W-1:0] read_word;
  reg                        edge_down_busy;
  reg                        edge_down_full;
  reg                        edge_up_busy;
  integer                    column;
  integer                    group;

  always @* begin
    read_lanes = {(LANES * WORD_W) {1'b0}};
    for (column = 0; column < LAYERS; column = column + 1) begin
      read_lanes[(column%LANES)*WORD_W+:WORD_W] = read_lanes[(column%LANES)*WORD_W+:WORD_W] |
          (store_flat[column*WORD_W+:WORD_W] & {WORD_W{group_select[column/LANES]}});
    end
    read_word = read_lanes[r1_layer[LANE_W-1:0]*WORD_W+:WORD_W];
  end

  // Time neighbours across a group edge
  always @* begin
    edge_down_busy = 1'b0;
    edge_down_full = 1'b0;
    edge_up_busy = 1'b0;
    for (group = 1; group < GROUPS; group = group + 1) begin
      edge_down_busy = edge_down_busy | (busy_col[group*LANES-1] & group_select[group]);
      edge_down_full = edge_down_full | (up_full_col[group*LANES-1] & group_select[group]);
    end
    for (group = 0; group < GROUPS - 1; group = group + 1) begin
      edge_up_busy = edge_up_busy | (busy_col[(group+1)*LANES] & group_select[group]);
    end
  end

  wire [LANES-1:0] lane_busy;
  wire [LANES-2:0] lane_up_full;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign lane_busy[lane] = read_lanes[lane*WORD_W+`KUF_W_BUSY];
    end
    for (lane = 0; lane < LANES - 1; lane = lane + 1) begin : g_lane_full
      assign lane_up_full[lane] = read_lanes[lane*WORD_W+`KUF_W_FULL_LSB+`KUF_PORT_UP];
    end
  endgenerate

  wire [LANES-1:0] lane_pick = {{(LANES - 1) {1'b0}}, 1'b1} << r1_layer[LANE_W-1:0];

  assign word = read_word;

  // Far ends of the time edges
  wire far_down_busy = |(lane_pick & {lane_busy[2:0], edge_down_busy});
  wire far_up_busy = |(lane_pick & {edge_up_busy, lane_busy[3:1]});
  wire down_full = |(lane_pick & {lane_up_full, edge_down_full});

  wire [ID_W-1:0] word_root = word[`KUF_W_ROOT_MSB:`KUF_W_ROOT_LSB];
  wire [GROWTH_W-1:0] word_growth = word[`KUF_W_GROWTH_MSB:`KUF_W_GROWTH_LSB];
  wire [FULL_W-1:0] word_full = word[`KUF_W_FULL_MSB:`KUF_W_FULL_LSB];
  wire word_defect = word[`KUF_W_DEFECT];
  wire word_parity = word[`KUF_W_PARITY];
  wire word_busy = word[`KUF_W_BUSY];

  wire [ID_W-1:0] own_id = layer_id(id_base, r1_layer);
  wire is_root = word_root == own_id;

  // Spatial roles. Rows never end an edge on the boundary, only columns do.
  wire in_code = row_code && column_code;
  wire [LINKS-1:0] column_peer = {column_east, column_west, column_east, column_west};

  assign spatial_edge = {LINKS{in_code}} & {row_south, row_south, row_north, row_north};
  assign spatial_boundary = spatial_edge & ~column_peer;
  assign spatial_neighbour = spatial_edge & column_peer;

  // Time roles of the addressed layer
  wire time_on = cfg_time_edges && in_code;
  wire top_layer = r1_layer == last_layer;
  wire up_edge = time_on && !(top_layer && cfg_final);
  wire up_boundary = time_on && top_layer && !cfg_final;
  wire down_edge = time_on && (r1_layer != {LAYER_W{1'b0}});
  wire [FULL_W-1:0] role_boundary = {up_boundary, spatial_boundary};
  wire [PORTS-1:0] role_neighbour = {down_edge, up_edge && !up_boundary, spatial_neighbour};
  wire [PORTS-1:0] full = {down_full, word_full};

  // Edge rule. A GROW scan's need is the boundary weight less 1, and the
  // open time boundary takes the new growth against the time weight.
  wire reach = word_growth >= r1_need;
  wire growth_step = word_growth != `KUF_GROWTH_MAX;
  wire [GROWTH_W-1:0] growth_next = word_growth + {{(GROWTH_W - 1) {1'b0}}, growth_step};
  wire reach_open = growth_next >= cfg_time_weight;

  reg port_full;
  reg newly_full;
  reg [PORTS-1:0] port_select;
  reg [FULL_W-1:0] full_next;
  reg [GROWTH_W-1:0] growth_write;
  reg defect_next;
  reg parity_next;
  reg busy_next;
  reg [LINKS-1:0] load_erased;
  reg load_up_erased;
  wire boundary_adopt = |(word_full & role_boundary);

  always @* begin
    root_next = word_root;
    growth_write = word_growth;
    full_next = word_full;
    defect_next = word_defect;
    parity_next = word_parity;
    busy_next = word_busy;
    send = {PORTS{1'b0}};
    token = 1'b0;
    send_kind = `KUF_KIND_ROOT;
    s1_write = 1'b0;
    port_select = {{(PORTS - 1) {1'b0}}, 1'b1} << r1_port;
    port_full = |(full & port_select);
    newly_full = reach && !port_full;
    load_erased = r1_root[LINKS:1] & spatial_edge;
    load_up_erased = r1_root[LINKS+1] && up_edge;

    case (r1_source)
      SOURCE_LOAD: begin
        s1_write = 1'b1;
        root_next = own_id;
        growth_write = {GROWTH_W{1'b0}};
        full_next = {load_up_erased, load_erased};
        defect_next = r1_root[0];
        parity_next = r1_root[0];
        busy_next = |{load_up_erased, load_erased};
      end

      SOURCE_ACCESS: begin
        if (r1_port == ACCESS_TARGET) begin
          case (r1_kind)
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
        if (r1_kind[0] == `KUF_KIND_ROOT) begin
          // The down bit lives in the layer below, which our push will set
          if (newly_full) begin
            full_next = word_full | port_select[FULL_W-1:0];
            busy_next = 1'b1;
          end
          if (port_full || reach) begin
            if (r1_root < word_root) begin
              root_next = r1_root;
              busy_next = 1'b1;
            end else if (r1_root != word_root) begin
              busy_next = 1'b1;
            end
          end
        end else if (port_full && !word_parity && !word_busy) begin
          parity_next = 1'b1;
        end
      end

      default: begin
        s1_write = 1'b1;
        case (r1_kind)
          PHASE_MERGE: begin
            // Own IDs are never 0, so a vertex that adopts the boundary is no root
            if (boundary_adopt) begin
              root_next = {ID_W{1'b0}};
            end
            if (word_parity && (boundary_adopt || !is_root)) begin
              parity_next = 1'b0;
              token = !boundary_adopt && (word_root != {ID_W{1'b0}});
            end
            send = role_neighbour;
            send_kind = `KUF_KIND_ROOT;
            busy_next = 1'b0;
          end
          PHASE_GROW: begin
            // A toggle between the pick and this read can leave clear parity
            send_kind = `KUF_KIND_ODD;
            if (word_parity) begin
              send = full & role_neighbour;
              growth_write = growth_next;
              full_next = word_full | (role_boundary & {reach_open, {LINKS{reach}}});
            end
            parity_next = word_parity && is_root;
            busy_next = 1'b1;
          end
          // Contact job of the boundary list
          default: begin
            parity_next = boundary_adopt;
          end
        endcase
      end
    endcase

    if (!r1_valid) begin
      s1_write = 1'b0;
      send = {PORTS{1'b0}};
      token = 1'b0;
    end

    write_word = {busy_next, parity_next, defect_next, full_next, growth_write, root_next};
  end

  // Access response, zero unless this tile is the target or faces it
  wire access_read_done = r1_valid && (r1_source == SOURCE_ACCESS) &&
      ((r1_kind == `KUF_ACC_READ) || (r1_kind == `KUF_ACC_READ_MARK));
  wire [LINKS-1:0] facing;

  genvar port;
  generate
    for (port = 0; port < LINKS; port = port + 1) begin : g_facing
      assign facing[LINKS-1-port] = access_read_done && (r1_port == port) &&
          spatial_neighbour[port];
    end
  endgenerate

  // The spatial role bits of the target are static and are added after the register
  assign target_read = access_read_done && (r1_port == ACCESS_TARGET);
  assign resp_flags = target_read ? word[WORD_W-1:`KUF_W_FULL_LSB] : {(WORD_W - `KUF_W_FULL_LSB) {1'b0}};
  assign resp_down_full = target_read && down_full;
  assign resp_time_edge = target_read ? {down_edge, up_edge} : 2'b00;
  assign resp_up_boundary = target_read && up_boundary;
  assign resp_far_visited = target_read ? {
    role_neighbour[`KUF_PORT_DOWN] && far_down_busy,
    role_neighbour[`KUF_PORT_UP] && far_up_busy,
    {LINKS{1'b0}}
  } : {2'b00, facing & {LINKS{word_busy}}};

endmodule
