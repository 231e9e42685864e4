`include "kuf_defs.vh"

// Stage 0 of the vertex tile: picks one job per cycle from the load bus, the
// access bus, the time pushes, the four link inputs and the tile's own scan,
// and shapes its layer, kind, root, need and port for the stage 1 register.
// The scan and the min leaf share one first-set search over the layer columns.
module kuf_tile_select #(
    parameter LAYERS = `KUF_LAYERS
) (
    input  wire [                      1:0] phase,
    input  wire                             probe_turn,
    input  wire                             scan_pending,
    input  wire                             min_mode,
    input  wire [         `KUF_LAYER_W-1:0] cfg_layers,
    input  wire [         `KUF_LAYER_W-1:0] cfg_commit_layers,
    input  wire [ `KUF_CLASS_WEIGHTS_W-1:0] cfg_weights,
    input  wire [               LAYERS-1:0] busy_col,
    input  wire [               LAYERS-1:0] parity_col,
    input  wire                             contact_pass,
    input  wire [               LAYERS-1:0] defect_col,
    input  wire                             r1_valid,
    input  wire [                      1:0] r1_source,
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
    input  wire [           `KUF_LINKS-1:0] li_req,
    input  wire [`KUF_LINKS*`KUF_MSG_W-1:0] li_data,
    input  wire [           `KUF_LINKS-1:0] li_ack,
    input  wire [           `KUF_LINKS-1:0] lo_req,
    input  wire [           `KUF_LINKS-1:0] lo_ack,
    input  wire                             push_up,
    input  wire                             push_down,
    input  wire                             tok_valid,
    input  wire [         `KUF_LAYER_W-1:0] msg_layer,
    input  wire                             msg_kind,
    input  wire [            `KUF_ID_W-1:0] msg_root,
    input  wire [        `KUF_GROWTH_W-1:0] msg_growth,
    output wire                             growing,
    output wire                             scan_turn,
    output wire                             scan_waiting,
    output wire                             search_found,
    output wire                             min_found,
    output wire [         `KUF_LAYER_W-1:0] min_layer,
    output wire [         `KUF_LAYER_W-1:0] last_layer,
    output wire                             outputs_free,
    output wire [           `KUF_LINKS-1:0] link_take,
    output wire                             push_up_take,
    output wire                             push_down_take,
    output wire                             s0_valid,
    output wire [                      1:0] s0_source,
    output wire [         `KUF_LAYER_W-1:0] s0_layer,
    output wire [                      1:0] s0_kind,
    output wire [            `KUF_ID_W-1:0] s0_root,
    output wire [        `KUF_GROWTH_W-1:0] s0_need,
    output wire [                      2:0] s0_port
);

  localparam LAYER_W = `KUF_LAYER_W;
  localparam ID_W = `KUF_ID_W;
  localparam MSG_W = `KUF_MSG_W;
  localparam LINKS = `KUF_LINKS;
  localparam GROWTH_W = `KUF_GROWTH_W;
  localparam WEIGHT_W = `KUF_WEIGHT_W;
  localparam integer LAYER_COUNT = LAYERS;
  localparam [LAYER_W:0] LAYER_LIMIT = LAYER_COUNT[LAYER_W:0];

  localparam [1:0] SOURCE_LOAD = 2'd0;
  localparam [1:0] SOURCE_ACCESS = 2'd1;
  localparam [1:0] SOURCE_MESSAGE = 2'd2;
  localparam [1:0] SOURCE_SCAN = 2'd3;

  localparam [1:0] PHASE_IDLE = 2'd0;
  localparam [1:0] PHASE_GROW = 2'd3;

  localparam [2:0] ACCESS_TARGET = 3'd7;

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

  // Shared search
  //
  // While growing the scan and the probe alternate every cycle, and between
  // growth phases the probe runs every cycle for the min leaf. The growth
  // probe looks for parity on idle vertices, which is every parity bit once
  // the tile is quiet, and that is when the window manager samples the odd
  // flag. Layers at or above cfg_layers are never loaded, so a hit counts
  // only below its limit.
  //
  // Parity enters the idle list ungated, which saves a gate per layer. PEEL
  // follows a quiet MERGE with the odd flag low, so every loaded parity bit
  // is clear until the contact pass writes each vertex's boundary contact
  // into it. The peeling engine asks for that pass at its first boundary
  // root and marks every contact vertex before it samples for defects again,
  // so the parity bits serve as the boundary list and never show in the
  // defect list.
  assign growing   = phase != PHASE_IDLE;
  assign scan_turn = growing && !probe_turn;

  wire busy_list = scan_turn && (phase != PHASE_GROW);
  wire defect_list = !growing && !min_mode;
  wire [LAYERS-1:0] idle_bits = parity_col | (defect_col & {LAYERS{defect_list}});

  wire [LAYERS-1:0] search_bits = busy_list ? busy_col : (idle_bits & ~busy_col);
  wire [LAYER_W-1:0] search_limit = (growing || min_mode) ? cfg_layers : cfg_commit_layers;

  wire [LAYER_W-1:0] search_layer = first_set(search_bits);
  assign search_found = (|search_bits) && (search_layer < search_limit);

  assign min_found = search_found;
  assign last_layer = cfg_layers - 1'b1;
  assign min_layer = search_layer;

  wire scan_found = scan_turn && search_found;
  wire scan_in_flight = r1_valid && (r1_source == SOURCE_SCAN);
  wire scan_ready = scan_found && outputs_free && !scan_in_flight;

  assign outputs_free = ~|lo_req && ~|lo_ack && !push_up && !push_down && !tok_valid;
  assign scan_waiting = scan_turn ? search_found : scan_pending;

  // Access decode from the row and slot selects of the array
  wire access_read = (acc_op == `KUF_ACC_READ) || (acc_op == `KUF_ACC_READ_MARK);
  wire access_target = acc_row_own && acc_slot_own;
  wire [LINKS-1:0] access_neighbour = {LINKS{access_read}} & {
    acc_row_south && acc_slot_east,
    acc_row_south && acc_slot_west,
    acc_row_north && acc_slot_east,
    acc_row_north && acc_slot_west
  };
  wire access_take = acc_valid && ({1'b0, acc_layer} < LAYER_LIMIT) &&
      (access_target || (|access_neighbour));
  wire [2:0] access_port = access_target ? ACCESS_TARGET : {
    1'b0, access_neighbour[3] | access_neighbour[2], access_neighbour[3] | access_neighbour[1]
  };

  // Source selects, highest priority first
  wire [LINKS-1:0] link_pending = li_req & ~li_ack;
  wire take_load = load_valid;
  wire take_access = !take_load && access_take;
  wire take_up = !take_load && !access_take && push_up;
  wire take_down = !take_load && !access_take && !push_up && push_down;
  wire link_turn = !take_load && !access_take && !push_up && !push_down;
  wire [LINKS-1:0] link_first = link_pending & ~{link_pending[LINKS-2:0], 1'b0} &
      ~{link_pending[LINKS-3:0], 2'b00} & ~{link_pending[0], 3'b000};
  wire take_link = |link_take;
  wire take_scan = link_turn && !(|link_pending) && scan_ready;
  wire take_push = take_up || take_down;

  assign link_take = link_turn ? link_first : {LINKS{1'b0}};
  assign push_up_take = take_up;
  assign push_down_take = take_down;

  // Incoming message of the chosen port
  reg [LAYER_W-1:0] link_layer;
  reg link_kind;
  reg [ID_W-1:0] link_root;
  reg [GROWTH_W-1:0] link_growth;
  integer pick;

  always @* begin
    link_layer = {LAYER_W{1'b0}};
    link_kind = 1'b0;
    link_root = {ID_W{1'b0}};
    link_growth = {GROWTH_W{1'b0}};
    for (pick = 0; pick < LINKS; pick = pick + 1) begin
      link_layer = link_layer |
          (li_data[pick*MSG_W+`KUF_M_LAYER_LSB+:LAYER_W] & {LAYER_W{link_take[pick]}});
      link_kind = link_kind | (li_data[pick*MSG_W+`KUF_M_KIND] && link_take[pick]);
      link_root = link_root | (li_data[pick*MSG_W+`KUF_M_ROOT_LSB+:ID_W] & {ID_W{link_take[pick]}});
      link_growth = link_growth |
          (li_data[pick*MSG_W+`KUF_M_GROWTH_LSB+:GROWTH_W] & {GROWTH_W{link_take[pick]}});
    end
  end

  // Job fields
  wire [LAYER_W-1:0] push_layer = take_up ? msg_layer + 1'b1 : msg_layer - 1'b1;

  assign s0_valid = take_load || take_access || take_push || take_link || take_scan;
  assign s0_source = take_load ? (contact_pass ? SOURCE_SCAN : SOURCE_LOAD) : take_access ? SOURCE_ACCESS :
      (take_push || take_link) ? SOURCE_MESSAGE : SOURCE_SCAN;
  assign s0_layer = ({LAYER_W{take_load}} & load_layer) | ({LAYER_W{take_access}} & acc_layer) |
      ({LAYER_W{take_push}} & push_layer) | link_layer | ({LAYER_W{take_scan}} & search_layer);
  assign s0_kind = ({2{take_access}} & acc_op) | {1'b0, (take_push && msg_kind) || link_kind} |
      ({2{take_scan}} & phase);
  assign s0_root = ({ID_W{take_load}} &
      {{(ID_W - LINKS - 2) {1'b0}}, load_time_erasure, load_erasure, load_defect}) |
      ({ID_W{take_push}} & msg_root) | link_root;

  // Need: the growth the receiver must hold for the edge to be full, that is
  // the class weight less the sender's growth, or less 1 for a GROW scan,
  // whose boundary ports then fill once the old growth reaches it. The scan
  // pick settles last, so both needs are formed first and it only selects.
  wire link_diagonal = link_take[0] || link_take[3];
  wire link_antidiagonal = link_take[1] || link_take[2];
  wire [WEIGHT_W-1:0] message_weight = ({WEIGHT_W{link_diagonal}} & cfg_weights[0+:WEIGHT_W]) |
      ({WEIGHT_W{link_antidiagonal}} & cfg_weights[WEIGHT_W+:WEIGHT_W]) |
      ({WEIGHT_W{take_push}} & cfg_weights[2*WEIGHT_W+:WEIGHT_W]);
  wire [GROWTH_W-1:0] message_growth = ({GROWTH_W{take_push}} & msg_growth) | link_growth;
  wire [GROWTH_W:0] message_difference = {1'b0, message_weight} - {1'b0, message_growth};
  wire [GROWTH_W-1:0] message_need = message_difference[GROWTH_W] ? {GROWTH_W{1'b0}} :
      message_difference[GROWTH_W-1:0];
  wire [GROWTH_W:0] scan_difference = {1'b0, cfg_weights[3*WEIGHT_W+:WEIGHT_W]} - 1'b1;
  wire [GROWTH_W-1:0] scan_need = scan_difference[GROWTH_W] ? {GROWTH_W{1'b0}} :
      scan_difference[GROWTH_W-1:0];

  assign s0_need = take_scan ? scan_need : message_need;
  assign s0_port = ({3{take_access}} & access_port) | ({3{take_up}} & `KUF_PORT_DOWN) |
      ({3{take_down}} & `KUF_PORT_UP) | {1'b0, link_take[3] | link_take[2], link_take[3] | link_take[1]};

endmodule
