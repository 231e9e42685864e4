// Peeling engine
//
// We take the smallest unvisited commit-region defect from the min tree, read
// its root and build the cluster's BFS list over the access bus with up to
// CREDITS reads in flight, marking each vertex as it is listed. A CAM of the
// recently listed vertices covers marks that have not reached the array yet.
// The reverse pass (kuf_peel_reverse) then walks the list backwards and emits
// the parent edge of every vertex left with a defect. A boundary root first
// has the array write every vertex's boundary contact into its parity bit,
// one load beat a layer, and the list then starts from the contact vertices.

`include "kuf_defs.vh"

module kuf_peel #(
    parameter MAX_DISTANCE = `KUF_MAX_DISTANCE,
    parameter MAX_WINDOW   = `KUF_MAX_WINDOW,
    parameter ACC_LATENCY  = 2 * `KUF_SIZE_TREE_DEPTH(`KUF_MAX_DISTANCE) + `KUF_TILE_PIPE_DEPTH,
    parameter MIN_DEPTH    = `KUF_SIZE_TREE_DEPTH(`KUF_MAX_DISTANCE),
    parameter CREDITS      = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire                    start,
    input  wire [`KUF_LAYER_W-1:0] start_layers,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`KUF_LAYER_W-1:0] start_commit_layers,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                    done,

    output wire                     acc_valid,
    output wire [`KUF_ACC_OP_W-1:0] acc_op,
    output wire [ `KUF_LAYER_W-1:0] acc_layer,
    output wire [  `KUF_TILE_W-1:0] acc_tile,

    output wire                    contact_valid,
    output wire [`KUF_LAYER_W-1:0] contact_layer,

    input wire                   resp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`KUF_WORD_W-1:0] resp_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                   resp_down_full,
    input wire [ `KUF_PORTS-1:0] resp_far_visited,
    input wire [ `KUF_PORTS-1:0] resp_role_edge,
    input wire [ `KUF_PORTS-1:0] resp_role_boundary,

    output wire                    min_mode,
    input  wire                    min_valid,
    input  wire [`KUF_LAYER_W-1:0] min_layer,
    input  wire [ `KUF_TILE_W-1:0] min_tile,

    output wire                          edge_valid,
    input  wire                          edge_ready,
    output wire                          edge_end,
    output wire [      `KUF_LAYER_W-1:0] edge_layer,
    output wire [       `KUF_TILE_W-1:0] edge_tile,
    output wire [$clog2(`KUF_PORTS)-1:0] edge_port,

    output wire cluster
);

  localparam SLOTS = `KUF_SIZE_SLOTS(MAX_DISTANCE);
  localparam TILES = `KUF_SIZE_TILES(MAX_DISTANCE);

  // Entry 0 is never used, so parent 0 can mean none
  localparam LIST_DEPTH = `KUF_SIZE_BFS_DEPTH(MAX_DISTANCE, MAX_WINDOW) + 1;
  localparam INDEX_W = $clog2(LIST_DEPTH);
  localparam PORT_W = $clog2(`KUF_PORTS);
  localparam LAYER_W = `KUF_LAYER_W;
  localparam TILE_W = `KUF_TILE_W;
  localparam KEY_W = LAYER_W + TILE_W;
  localparam CREDIT_W = $clog2(CREDITS);

  // The min tree shows a mark, a contact beat or a mode change issued in
  // cycle c from cycle c + ACC_LATENCY + MIN_DEPTH on. Two more cycles cover
  // the tile's leaf register and the sample register here.
  localparam SETTLE = ACC_LATENCY + MIN_DEPTH + 2;
  localparam SETTLE_W = $clog2(SETTLE + 1);

  // Every vertex listed after the oldest mark a response may have missed:
  // ACC_LATENCY cycles before its read, plus six per read still ahead of it.
  localparam CAM_DEPTH = ACC_LATENCY + 6 * CREDITS;

  // List entry fields
  localparam E_LAYER = 0;
  localparam E_TILE = E_LAYER + LAYER_W;
  localparam E_PORT = E_TILE + TILE_W;
  localparam E_PARENT = E_PORT + PORT_W;
  localparam E_DEFECT = E_PARENT + INDEX_W;
  localparam ENTRY_W = E_DEFECT + 1;

  // Engine states
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_SETTLE = 4'd1;
  localparam [3:0] ST_ROOT = 4'd2;
  localparam [3:0] ST_SPLIT = 4'd3;
  localparam [3:0] ST_GATHER_SETTLE = 4'd4;
  localparam [3:0] ST_GATHER_READ = 4'd5;
  localparam [3:0] ST_BFS = 4'd6;
  localparam [3:0] ST_REVERSE = 4'd7;
  localparam [3:0] ST_END = 4'd8;
  localparam [3:0] ST_DRAIN = 4'd9;
  localparam [3:0] ST_CONTACT = 4'd10;

  reg     [              3:0] state_reg;
  reg     [              3:0] state_next;
  reg     [     SETTLE_W-1:0] settle_reg;
  reg                         min_mode_reg;
  reg                         min_mode_next;
  reg     [      LAYER_W-1:0] layers_reg;

  // Access request register
  reg                         acc_valid_reg;
  reg     [`KUF_ACC_OP_W-1:0] acc_op_reg;
  reg     [      LAYER_W-1:0] acc_layer_reg;
  reg     [       TILE_W-1:0] acc_tile_reg;
  reg                         acc_valid_next;
  reg     [`KUF_ACC_OP_W-1:0] acc_op_next;
  reg     [      LAYER_W-1:0] acc_layer_next;
  reg     [       TILE_W-1:0] acc_tile_next;
  wire                        acc_marks;

  // Contact beat register
  reg                         contact_valid_reg;
  reg     [      LAYER_W-1:0] contact_layer_reg;
  reg                         contact_valid_next;
  reg     [      LAYER_W-1:0] contact_layer_next;
  wire                        contact_last;

  // List pointers
  reg     [      INDEX_W-1:0] tail_reg;
  reg     [      INDEX_W-1:0] head_reg;
  reg     [      INDEX_W-1:0] issue_reg;
  reg     [      INDEX_W-1:0] resp_reg;
  reg                         pointers_clear;
  reg                         pointers_boundary;
  wire    [      INDEX_W-1:0] in_flight;

  // Reads in flight, one slot per credit
  reg     [      LAYER_W-1:0] slot_layer_reg      [0:CREDITS-1];
  reg     [       TILE_W-1:0] slot_tile_reg       [0:CREDITS-1];
  reg     [       PORT_W-1:0] slot_port_reg       [0:CREDITS-1];
  reg     [      INDEX_W-1:0] slot_parent_reg     [0:CREDITS-1];
  reg     [   `KUF_PORTS-1:0] slot_cand_reg       [0:CREDITS-1];
  reg                         slot_defect_reg     [0:CREDITS-1];

  // Sampled vertex
  reg     [      LAYER_W-1:0] sample_layer_reg;
  reg     [       TILE_W-1:0] sample_tile_reg;
  reg     [    `KUF_ID_W-1:0] sample_id_reg;
  wire                        root_direct;

  // Backlog issue
  reg                         issuer_ready_reg;
  reg                         issuer_read;
  reg                         issuer_issue;

  // Reverse pass
  wire                        rev_start;
  wire                        rev_active;
  wire                        rev_done;
  wire                        rev_ram_ce;
  wire                        rev_ram_we;
  wire    [      INDEX_W-1:0] rev_ram_addr;
  wire    [      ENTRY_W-1:0] rev_ram_wdata;

  // List RAM port
  reg                         ram_ce;
  reg                         ram_we;
  reg     [      INDEX_W-1:0] ram_addr;
  reg     [      ENTRY_W-1:0] ram_wdata;
  wire    [      ENTRY_W-1:0] ram_rdata;

  // End marker on the edge register
  reg                         edge_load_end;
  wire                        edge_free;

  reg                         done_reg;
  reg                         cluster_reg;
  reg                         cluster_done;

  // Response decode
  wire    [    `KUF_ID_W-1:0] resp_root;
  wire    [   `KUF_PORTS-1:0] resp_full;
  wire    [   `KUF_PORTS-1:0] resp_grown;
  wire    [   `KUF_PORTS-1:0] resp_cand;
  wire    [   `KUF_PORTS-1:0] resp_boundary_grown;
  reg     [       PORT_W-1:0] resp_boundary_port;

  // Root split
  wire                        split_in_valid;
  wire                        split_out_valid;
  wire    [      LAYER_W-1:0] split_layer;
  wire    [       TILE_W-1:0] split_tile;

  // Head expansion
  wire    [     CREDIT_W-1:0] head_slot;
  wire                        head_returned;
  wire    [   `KUF_PORTS-1:0] head_cand;
  wire    [      LAYER_W-1:0] head_layer;
  wire    [       TILE_W-1:0] head_tile;
  wire    [       PORT_W-1:0] cand_port;
  wire    [       PORT_W-1:0] cand_far_port;
  wire    [      LAYER_W-1:0] cand_layer;
  wire    [       TILE_W-1:0] cand_tile;
  wire                        cand_hit;
  wire                        expand;
  wire                        retire;

  // List append
  reg                         enq_valid;
  reg     [      LAYER_W-1:0] enq_layer;
  reg     [       TILE_W-1:0] enq_tile;
  reg     [       PORT_W-1:0] enq_port;
  reg     [      INDEX_W-1:0] enq_parent;
  wire                        enq_bypass;
  wire    [     CREDIT_W-1:0] tail_slot;
  wire                        min_sample;
  wire                        bfs_complete;

  // List appends, also read by the bound checker
  wire                        list_push;
  wire                        gather_push;
  wire    [      LAYER_W-1:0] list_push_layer;
  wire    [       TILE_W-1:0] list_push_tile;

  integer                     port;

  // Response fields
  assign resp_root = resp_word[`KUF_W_ROOT_MSB:`KUF_W_ROOT_LSB];
  assign resp_full = {resp_down_full, resp_word[`KUF_W_FULL_MSB:`KUF_W_FULL_LSB]};
  assign resp_grown = resp_role_edge & resp_full;
  assign resp_cand = resp_grown & ~resp_role_boundary & ~resp_far_visited;
  assign resp_boundary_grown = resp_grown & resp_role_boundary;

  // First grown boundary port in port order
  always @(*) begin
    resp_boundary_port = {PORT_W{1'b0}};
    for (port = `KUF_PORTS - 1; port >= 0; port = port - 1) begin
      if (resp_boundary_grown[port]) begin
        resp_boundary_port = port[PORT_W-1:0];
      end
    end
  end

  // Head of the list under expansion
  assign in_flight = issue_reg - head_reg;
  assign head_slot = head_reg[CREDIT_W-1:0];
  assign head_returned = (head_reg != resp_reg);
  assign head_cand = slot_cand_reg[head_slot];
  assign head_layer = slot_layer_reg[head_slot];
  assign head_tile = slot_tile_reg[head_slot];
  assign expand = (state_reg == ST_BFS) && head_returned && (head_cand != {`KUF_PORTS{1'b0}});
  assign retire = (state_reg == ST_BFS) && head_returned && (head_cand == {`KUF_PORTS{1'b0}});

  // Next candidate in edge order and the vertex across it
  kuf_peel_neighbour #(
      .SLOTS(SLOTS),
      .TILES(TILES)
  ) u_neighbour (
      .cand     (head_cand),
      .layer    (head_layer),
      .tile     (head_tile),
      .port     (cand_port),
      .far_port (cand_far_port),
      .far_layer(cand_layer),
      .far_tile (cand_tile)
  );

  kuf_peel_cam #(
      .DEPTH(CAM_DEPTH),
      .KEY_W(KEY_W)
  ) u_cam (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (pointers_clear),
      .push_valid(list_push && !gather_push),
      .push_key  ({list_push_layer, list_push_tile}),
      .find_key  ({cand_layer, cand_tile}),
      .find_hit  (cand_hit)
  );

  kuf_vertex_split #(
      .TILES(TILES)
  ) u_split (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (split_in_valid),
      .in_id    (resp_root),
      .out_valid(split_out_valid),
      .out_layer(split_layer),
      .out_tile (split_tile)
  );

  // A sampled vertex that is its own root starts the list from its own read
  assign root_direct = (state_reg == ST_ROOT) && resp_valid && (resp_root == sample_id_reg);
  assign split_in_valid = (state_reg == ST_ROOT) && resp_valid && (resp_root != {`KUF_ID_W{1'b0}})
                          && !root_direct;

  // List append: the root, or an unlisted neighbour of the head
  always @(*) begin
    enq_valid  = 1'b0;
    enq_layer  = cand_layer;
    enq_tile   = cand_tile;
    enq_port   = cand_far_port;
    enq_parent = head_reg;
    if (state_reg == ST_SPLIT) begin
      enq_valid  = split_out_valid;
      enq_layer  = split_layer;
      enq_tile   = split_tile;
      enq_port   = {PORT_W{1'b0}};
      enq_parent = {INDEX_W{1'b0}};
    end else if (expand) begin
      enq_valid = !cand_hit;
    end
  end

  // Read straight away when nothing waits in the backlog and a credit is free
  assign enq_bypass = (issue_reg == tail_reg) && (in_flight < CREDITS[INDEX_W-1:0]);
  assign tail_slot  = tail_reg[CREDIT_W-1:0];

  // Backlog reads use cycles the expansion leaves free on the RAM and the bus
  always @(*) begin
    issuer_read = (state_reg == ST_BFS) && !issuer_ready_reg && (issue_reg != tail_reg)
                  && (in_flight < CREDITS[INDEX_W-1:0]) && !retire && !enq_valid;
    issuer_issue = (state_reg == ST_BFS) && issuer_ready_reg && !enq_valid;
  end

  assign min_sample = ((state_reg == ST_SETTLE) || (state_reg == ST_GATHER_SETTLE))
                      && (settle_reg == {SETTLE_W{1'b0}});
  assign bfs_complete = (state_reg == ST_BFS) && (head_reg == tail_reg) && !issuer_ready_reg;

  // Engine sequence
  always @(*) begin
    state_next = state_reg;
    min_mode_next = min_mode_reg;
    pointers_clear = 1'b0;
    pointers_boundary = 1'b0;
    edge_load_end = 1'b0;
    cluster_done = 1'b0;
    case (state_reg)
      ST_IDLE: begin
        min_mode_next = `KUF_MIN_DEFECT;
        if (start) begin
          state_next = ST_SETTLE;
        end
      end
      // The tree turns to BOUNDARY mode while the root is read. A vertex
      // root turns it back in the cycle of its first mark, which costs no
      // extra settling, and a boundary root settles again after its contact
      // pass.
      ST_SETTLE: begin
        if (min_sample) begin
          if (min_valid) begin
            min_mode_next = `KUF_MIN_BOUNDARY;
            state_next = ST_ROOT;
          end else begin
            state_next = ST_END;
          end
        end
      end
      ST_ROOT: begin
        if (resp_valid) begin
          pointers_clear = 1'b1;
          if (resp_root == {`KUF_ID_W{1'b0}}) begin
            pointers_boundary = 1'b1;
            state_next = contact_last ? ST_GATHER_SETTLE : ST_CONTACT;
          end else if (root_direct) begin
            min_mode_next = `KUF_MIN_DEFECT;
            state_next = ST_BFS;
          end else begin
            min_mode_next = `KUF_MIN_DEFECT;
            state_next = ST_SPLIT;
          end
        end
      end
      ST_SPLIT: begin
        if (split_out_valid) begin
          state_next = ST_BFS;
        end
      end
      ST_CONTACT: begin
        if (contact_last) begin
          state_next = ST_GATHER_SETTLE;
        end
      end
      ST_GATHER_SETTLE: begin
        if (min_sample) begin
          if (min_valid) begin
            state_next = ST_GATHER_READ;
          end else begin
            min_mode_next = `KUF_MIN_DEFECT;
            state_next = ST_BFS;
          end
        end
      end
      ST_GATHER_READ: begin
        if (resp_valid) begin
          state_next = ST_GATHER_SETTLE;
        end
      end
      ST_BFS: begin
        if (bfs_complete) begin
          if (tail_reg <= 1) begin
            cluster_done = 1'b1;
            state_next   = ST_SETTLE;
          end else begin
            state_next = ST_REVERSE;
          end
        end
      end
      ST_REVERSE: begin
        if (rev_done) begin
          cluster_done = 1'b1;
          state_next   = ST_SETTLE;
        end
      end
      ST_END: begin
        if (edge_free) begin
          edge_load_end = 1'b1;
          state_next = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if (edge_ready) begin
          state_next = ST_IDLE;
        end
      end
      default: begin
        state_next = ST_IDLE;
      end
    endcase
  end

  // Access requests
  always @(*) begin
    acc_valid_next = 1'b0;
    acc_op_next = `KUF_ACC_READ;
    acc_layer_next = enq_layer;
    acc_tile_next = enq_tile;
    if (enq_valid) begin
      acc_valid_next = 1'b1;
      acc_op_next = enq_bypass ? `KUF_ACC_READ_MARK : `KUF_ACC_MARK;
    end else if (issuer_issue) begin
      acc_valid_next = 1'b1;
      acc_layer_next = ram_rdata[E_LAYER+:LAYER_W];
      acc_tile_next  = ram_rdata[E_TILE+:TILE_W];
    end else if (root_direct) begin
      acc_valid_next = 1'b1;
      acc_op_next = `KUF_ACC_MARK;
      acc_layer_next = sample_layer_reg;
      acc_tile_next = sample_tile_reg;
    end else if (min_sample && min_valid) begin
      acc_valid_next = 1'b1;
      acc_op_next = (state_reg == ST_GATHER_SETTLE) ? `KUF_ACC_READ_MARK : `KUF_ACC_READ;
      acc_layer_next = min_layer;
      acc_tile_next = min_tile;
    end
  end

  assign acc_marks = acc_valid_next
                     && ((acc_op_next == `KUF_ACC_MARK) || (acc_op_next == `KUF_ACC_READ_MARK));

  // Contact pass: layer 0 is issued with the boundary root's response, then
  // one layer a cycle up to the window's top layer
  always @(*) begin
    contact_valid_next = (state_reg == ST_CONTACT)
                         || ((state_reg == ST_ROOT) && resp_valid && (resp_root == {`KUF_ID_W{1'b0}}));
    contact_layer_next = (state_reg == ST_CONTACT) ? contact_layer_reg + 1'b1 : {LAYER_W{1'b0}};
  end

  assign contact_last = ({1'b0, contact_layer_next} + 1'b1) >= {1'b0, layers_reg};

  // List RAM port
  always @(*) begin
    ram_ce = 1'b0;
    ram_we = 1'b0;
    ram_addr = tail_reg;
    ram_wdata = {1'b0, enq_parent, enq_port, enq_tile, enq_layer};
    if (state_reg == ST_BFS) begin
      if (retire) begin
        ram_ce = 1'b1;
        ram_we = 1'b1;
        ram_addr = head_reg;
        ram_wdata = {
          slot_defect_reg[head_slot],
          slot_parent_reg[head_slot],
          slot_port_reg[head_slot],
          head_tile,
          head_layer
        };
      end else if (enq_valid && !enq_bypass) begin
        ram_ce = 1'b1;
        ram_we = 1'b1;
      end else if (issuer_read) begin
        ram_ce   = 1'b1;
        ram_addr = issue_reg;
      end else if (bfs_complete && (tail_reg > 1)) begin
        ram_ce   = 1'b1;
        ram_addr = tail_reg - 1'b1;
      end
    end else if (state_reg == ST_GATHER_READ) begin
      ram_ce = resp_valid;
      ram_we = 1'b1;
      ram_wdata = {
        resp_word[`KUF_W_DEFECT],
        {INDEX_W{1'b0}},
        resp_boundary_port,
        sample_tile_reg,
        sample_layer_reg
      };
    end else if (rev_active) begin
      ram_ce    = rev_ram_ce;
      ram_we    = rev_ram_we;
      ram_addr  = rev_ram_addr;
      ram_wdata = rev_ram_wdata;
    end
  end

  kuf_ram_sp #(
      .DEPTH(LIST_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_list (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      min_mode_reg <= `KUF_MIN_DEFECT;
      layers_reg <= {LAYER_W{1'b0}};
      settle_reg <= {SETTLE_W{1'b0}};
      acc_valid_reg <= 1'b0;
      contact_valid_reg <= 1'b0;
      contact_layer_reg <= {LAYER_W{1'b0}};
      issuer_ready_reg <= 1'b0;
      done_reg <= 1'b0;
      cluster_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      min_mode_reg <= min_mode_next;
      if ((state_reg == ST_IDLE) && start) begin
        layers_reg <= start_layers;
      end
      if ((state_reg == ST_IDLE) || acc_marks || contact_valid_next || (min_mode_next != min_mode_reg)) begin
        settle_reg <= SETTLE[SETTLE_W-1:0];
      end else if (settle_reg != {SETTLE_W{1'b0}}) begin
        settle_reg <= settle_reg - 1'b1;
      end
      acc_valid_reg <= acc_valid_next;
      contact_valid_reg <= contact_valid_next;
      contact_layer_reg <= contact_layer_next;
      if (issuer_read) begin
        issuer_ready_reg <= 1'b1;
      end else if (issuer_issue) begin
        issuer_ready_reg <= 1'b0;
      end
      done_reg <= (state_reg == ST_DRAIN) && edge_ready;
      cluster_reg <= cluster_done;
    end
  end

  // Access request fields
  always @(posedge clk) begin
    acc_op_reg <= acc_op_next;
    acc_layer_reg <= acc_layer_next;
    acc_tile_reg <= acc_tile_next;
  end

  // List pointers
  always @(posedge clk) begin
    if (!rst_n || pointers_clear) begin
      tail_reg  <= {{(INDEX_W - 1) {1'b0}}, pointers_boundary || root_direct};
      head_reg  <= {{(INDEX_W - 1) {1'b0}}, pointers_boundary};
      issue_reg <= {{(INDEX_W - 1) {1'b0}}, pointers_boundary || root_direct};
      resp_reg  <= {{(INDEX_W - 1) {1'b0}}, pointers_boundary || root_direct};
    end else begin
      if (enq_valid || ((state_reg == ST_GATHER_READ) && resp_valid)) begin
        tail_reg <= tail_reg + 1'b1;
      end
      if ((enq_valid && enq_bypass) || issuer_issue) begin
        issue_reg <= issue_reg + 1'b1;
      end
      if ((state_reg == ST_BFS) && resp_valid) begin
        resp_reg <= resp_reg + 1'b1;
      end
      if (retire) begin
        head_reg <= head_reg + 1'b1;
      end
    end
  end

  // Slots: request fields at issue, response fields on return
  always @(posedge clk) begin
    if (enq_valid && enq_bypass) begin
      slot_layer_reg[tail_slot]  <= enq_layer;
      slot_tile_reg[tail_slot]   <= enq_tile;
      slot_port_reg[tail_slot]   <= enq_port;
      slot_parent_reg[tail_slot] <= enq_parent;
    end else if (issuer_issue) begin
      slot_layer_reg[issue_reg[CREDIT_W-1:0]]  <= ram_rdata[E_LAYER+:LAYER_W];
      slot_tile_reg[issue_reg[CREDIT_W-1:0]]   <= ram_rdata[E_TILE+:TILE_W];
      slot_port_reg[issue_reg[CREDIT_W-1:0]]   <= ram_rdata[E_PORT+:PORT_W];
      slot_parent_reg[issue_reg[CREDIT_W-1:0]] <= ram_rdata[E_PARENT+:INDEX_W];
    end
    if ((state_reg == ST_BFS) && resp_valid) begin
      slot_cand_reg[resp_reg[CREDIT_W-1:0]]   <= resp_cand;
      slot_defect_reg[resp_reg[CREDIT_W-1:0]] <= resp_word[`KUF_W_DEFECT];
    end
    if (root_direct) begin
      slot_layer_reg[0]  <= sample_layer_reg;
      slot_tile_reg[0]   <= sample_tile_reg;
      slot_port_reg[0]   <= {PORT_W{1'b0}};
      slot_parent_reg[0] <= {INDEX_W{1'b0}};
      slot_cand_reg[0]   <= resp_cand;
      slot_defect_reg[0] <= resp_word[`KUF_W_DEFECT];
    end
    if (expand) begin
      slot_cand_reg[head_slot] <= head_cand & ~({{(`KUF_PORTS - 1) {1'b0}}, 1'b1} << cand_port);
    end
  end

  // Sampled vertex and its ID
  always @(posedge clk) begin
    if (min_sample) begin
      sample_layer_reg <= min_layer;
      sample_tile_reg  <= min_tile;
    end
    sample_id_reg <= {{(`KUF_ID_W - LAYER_W) {1'b0}}, sample_layer_reg} * TILES[`KUF_ID_W-1:0]
                     + {{(`KUF_ID_W - TILE_W) {1'b0}}, sample_tile_reg} + 1'b1;
  end

  // Reverse pass and edge output
  assign rev_start = bfs_complete && (tail_reg > 1);

  kuf_peel_reverse #(
      .INDEX_W (INDEX_W),
      .ENTRY_W (ENTRY_W),
      .E_LAYER (E_LAYER),
      .E_TILE  (E_TILE),
      .E_PORT  (E_PORT),
      .E_PARENT(E_PARENT),
      .E_DEFECT(E_DEFECT)
  ) u_reverse (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (rev_start),
      .start_index (tail_reg - 1'b1),
      .active      (rev_active),
      .cluster_done(rev_done),
      .ram_ce      (rev_ram_ce),
      .ram_we      (rev_ram_we),
      .ram_addr    (rev_ram_addr),
      .ram_wdata   (rev_ram_wdata),
      .ram_rdata   (ram_rdata),
      .end_load    (edge_load_end),
      .edge_free   (edge_free),
      .edge_valid  (edge_valid),
      .edge_ready  (edge_ready),
      .edge_end    (edge_end),
      .edge_layer  (edge_layer),
      .edge_tile   (edge_tile),
      .edge_port   (edge_port)
  );

  assign gather_push = (state_reg == ST_GATHER_READ) && resp_valid;
  assign list_push = enq_valid || gather_push || root_direct;
  assign list_push_layer = enq_valid ? enq_layer : sample_layer_reg;
  assign list_push_tile = enq_valid ? enq_tile : sample_tile_reg;

  assign acc_valid = acc_valid_reg;
  assign acc_op = acc_op_reg;
  assign acc_layer = acc_layer_reg;
  assign acc_tile = acc_tile_reg;
  assign contact_valid = contact_valid_reg;
  assign contact_layer = contact_layer_reg;
  assign min_mode = min_mode_reg;
  assign done = done_reg;
  assign cluster = cluster_reg;

endmodule
