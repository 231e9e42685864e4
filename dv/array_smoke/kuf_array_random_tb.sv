// Random decodes on the 3x3x4 tile array with every bound checker running

`include "kuf_defs.vh"

module kuf_array_random_tb;

  localparam ROWS = 3;
  localparam SLOTS = 3;
  localparam LAYERS = 4;
  localparam TILES = ROWS * SLOTS;
  localparam DATA_BITS = (ROWS - 1) * (2 * SLOTS + 1);
  localparam WATCHDOG = 20000;

  parameter LINK_SLICES = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [`KUF_DIST_W-1:0] cfg_distance = 5'd5;
  logic [`KUF_LAYER_W-1:0] cfg_layers = 6'd1;
  logic [`KUF_LAYER_W-1:0] cfg_commit_layers = 6'd1;
  logic cfg_final = 1'b1;
  logic cfg_time_edges = 1'b0;
  logic cfg_basis = 1'b0;
  logic [`KUF_CLASS_WEIGHTS_W-1:0] cfg_weights = {`KUF_CLASSES{`KUF_WEIGHT_UNIT}};
  logic cmd_valid = 1'b0;
  logic [`KUF_CMD_W-1:0] cmd_code = `KUF_CMD_NOP;
  logic load_valid = 1'b0;
  logic [`KUF_LAYER_W-1:0] load_layer = '0;
  logic [TILES-1:0] load_defect = '0;
  logic [DATA_BITS-1:0] load_erasure = '0;
  logic [TILES-1:0] load_time_erasure = '0;
  logic acc_valid = 1'b0;
  logic [`KUF_ACC_OP_W-1:0] acc_op = `KUF_ACC_READ;
  logic [`KUF_LAYER_W-1:0] acc_layer = '0;
  logic [`KUF_TILE_W-1:0] acc_tile = '0;
  logic min_mode = 1'b0;
  logic token_ready = 1'b0;

  wire acc_resp_valid;
  wire [`KUF_WORD_W-1:0] acc_resp_word;
  wire acc_resp_down_full;
  wire [`KUF_PORTS-1:0] acc_resp_far_visited;
  wire [`KUF_PORTS-1:0] acc_resp_role_edge;
  wire [`KUF_PORTS-1:0] acc_resp_role_boundary;
  wire min_valid;
  wire [`KUF_LAYER_W-1:0] min_layer;
  wire [`KUF_TILE_W-1:0] min_tile;
  wire token_valid;
  wire [`KUF_ID_W-1:0] token_root;
  wire cpl_active;
  wire cpl_odd;

  kuf_tile_array #(
      .ROWS       (ROWS),
      .SLOTS      (SLOTS),
      .LAYERS     (LAYERS),
      .LINK_SLICES(LINK_SLICES)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .scan_en               (1'b0),
      .cfg_distance          (cfg_distance),
      .cfg_layers            (cfg_layers),
      .cfg_commit_layers     (cfg_commit_layers),
      .cfg_final             (cfg_final),
      .cfg_time_edges        (cfg_time_edges),
      .cfg_basis             (cfg_basis),
      .cfg_weights           (cfg_weights),
      .cmd_valid             (cmd_valid),
      .cmd_code              (cmd_code),
      .load_valid            (load_valid),
      .load_layer            (load_layer),
      .load_defect           (load_defect),
      .load_erasure          (load_erasure),
      .load_time_erasure     (load_time_erasure),
      .acc_valid             (acc_valid),
      .acc_op                (acc_op),
      .acc_layer             (acc_layer),
      .acc_tile              (acc_tile),
      .acc_resp_valid        (acc_resp_valid),
      .acc_resp_word         (acc_resp_word),
      .acc_resp_down_full    (acc_resp_down_full),
      .acc_resp_far_visited  (acc_resp_far_visited),
      .acc_resp_role_edge    (acc_resp_role_edge),
      .acc_resp_role_boundary(acc_resp_role_boundary),
      .min_mode              (min_mode),
      .min_valid             (min_valid),
      .min_layer             (min_layer),
      .min_tile              (min_tile),
      .token_valid           (token_valid),
      .token_root            (token_root),
      .token_ready           (token_ready),
      .cpl_active            (cpl_active),
      .cpl_odd               (cpl_odd)
  );

  always #5 clk = ~clk;

  // Tree depth as the array computes it
  function automatic int tree_depth(input int count);
    int span;
    tree_depth = 1;
    for (span = 4; span < count; span = span * 4) tree_depth++;
  endfunction

  localparam CPL_DEPTH = tree_depth(TILES);
  localparam SETTLE = tree_depth(TILES) + `KUF_TILE_PIPE_DEPTH + CPL_DEPTH;

  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Inputs change only after the falling edge
  task automatic next_cycle();
    @(negedge clk);
    cmd_valid = 1'b0;
    load_valid = 1'b0;
    acc_valid = 1'b0;
  endtask

  // Longest waits seen, against the bounds the checkers assert
  int unsigned longest_active = 0;
  int unsigned longest_stall = 0;

  always @(posedge clk) begin
    if (rst_n && cpl_active && dut.u_array_checker.idle_count > longest_active)
      longest_active = dut.u_array_checker.idle_count;
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_watch_row
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_watch
      always @(posedge clk) begin
        if (dut.u_array_checker.g_progress_row[row].g_progress[slot].stall > longest_stall)
          longest_stall = dut.u_array_checker.g_progress_row[row].g_progress[slot].stall;
      end
    end
  end

  int unsigned tokens = 0;
  int unsigned long_waits = 0;
  int unsigned phases = 0;
  int unsigned contact_passes = 0;

  // Ends a phase by the completion rule. Tokens come out on a random ready
  // and go back as parity toggles. Reads are mixed in at random only in
  // PEEL, because a read must not reach a tile that holds a message, push or
  // token.
  task automatic run_phase(input logic [`KUF_CMD_W-1:0] code);
    int unsigned since;
    int unsigned quiet;
    int unsigned count_from;
    int id_queue[$];
    cmd_valid = 1'b1;
    cmd_code = code;
    next_cycle();
    since = 1;
    quiet = 0;
    count_from = SETTLE;
    phases++;
    while (quiet < CPL_DEPTH) begin
      token_ready = ($urandom_range(99) < 60);
      #1;
      if (token_valid && token_ready) begin
        tokens++;
        if (token_root != 0) id_queue.push_back(int'(token_root));
      end
      if (id_queue.size() != 0) begin
        int id;
        id = id_queue.pop_front() - 1;
        acc_valid = 1'b1;
        acc_op = `KUF_ACC_TOGGLE_PAR;
        acc_layer = id / TILES;
        acc_tile = id % TILES;
        count_from = since + SETTLE;
      end else if (code == `KUF_CMD_PEEL && $urandom_range(99) < 5) begin
        acc_valid = 1'b1;
        acc_op = `KUF_ACC_READ;
        acc_layer = $urandom_range(cfg_layers - 1);
        acc_tile = $urandom_range(TILES - 1);
        count_from = since + SETTLE;
      end
      next_cycle();
      token_ready = 1'b0;
      since++;
      if (since >= count_from) quiet = (cpl_active || token_valid || id_queue.size() != 0) ? 0 : quiet + 1;
      if (since > WATCHDOG) begin
        $error("phase %0d still active after %0d cycles (cycle watchdog)", code, WATCHDOG);
        $finish;
      end
    end
  endtask

  // Sometimes the inputs rest long enough for the tile bounds or the whole
  // completion bound to apply
  task automatic maybe_rest();
    int draw;
    draw = $urandom_range(99);
    if (draw < 3) begin
      long_waits++;
      repeat (dut.u_array_checker.COMPLETION_BOUND + 8) next_cycle();
    end else if (draw < 20) begin
      repeat ($urandom_range(2 * dut.u_array_checker.TILE_QUIET)) next_cycle();
    end
  endtask

  task automatic load_window();
    int erasure_percent;
    int defect_percent;
    cfg_distance = 5'd3 + 5'd2 * 5'($urandom_range(7));
    cfg_layers = 6'(1 + $urandom_range(LAYERS - 1));
    cfg_commit_layers = 6'($urandom_range(cfg_layers));
    cfg_final = $urandom_range(1);
    if (!cfg_final && cfg_commit_layers == cfg_layers) cfg_commit_layers = cfg_layers - 6'd1;
    cfg_time_edges = $urandom_range(1);
    cfg_basis = $urandom_range(1);
    for (int edge_class = 0; edge_class < `KUF_CLASSES; edge_class++)
      cfg_weights[edge_class*`KUF_WEIGHT_W+:`KUF_WEIGHT_W] =
          ($urandom_range(2) == 0) ? `KUF_WEIGHT_UNIT : `KUF_WEIGHT_W'(1 + $urandom_range(6));
    erasure_percent = ($urandom_range(3) == 0) ? 70 : $urandom_range(20);
    defect_percent = $urandom_range(40);
    cmd_valid = 1'b1;
    cmd_code = `KUF_CMD_LOAD;
    next_cycle();
    for (int layer = 0; layer < cfg_layers; layer++) begin
      for (int tile = 0; tile < TILES; tile++) load_defect[tile] = ($urandom_range(99) < defect_percent);
      for (int bit_index = 0; bit_index < DATA_BITS; bit_index++)
        load_erasure[bit_index] = ($urandom_range(99) < erasure_percent);
      // No time erasure where the layer has no up port, as in the window manager
      for (int tile = 0; tile < TILES; tile++)
        load_time_erasure[tile] = cfg_time_edges && !(cfg_final && layer + 1 == cfg_layers) &&
            ($urandom_range(99) < erasure_percent);
      load_valid = 1'b1;
      load_layer = 6'(layer);
      next_cycle();
      repeat ($urandom_range(2)) next_cycle();
    end
    repeat (`KUF_TILE_PIPE_DEPTH + 1 + $urandom_range(SETTLE)) next_cycle();
  endtask

  // Reads every vertex-layer of the window back to back, so that the array
  // checker sees both ends of every edge at rest
  task automatic read_window();
    for (int layer = 0; layer < cfg_layers; layer++) begin
      for (int tile = 0; tile < TILES; tile++) begin
        acc_valid = 1'b1;
        acc_op = `KUF_ACC_READ;
        acc_layer = 6'(layer);
        acc_tile = `KUF_TILE_W'(tile);
        next_cycle();
      end
    end
    repeat (2 * SETTLE) next_cycle();
  endtask

  // Load beats after PEEL are contact jobs, sent one a cycle as the peeling
  // engine does, with random defect and erasure lanes that must be ignored.
  // The next access waits for the pass to settle, as in the engine, because
  // the tile checker rejects a read that reaches a tile one cycle after a
  // contact beat.
  task automatic contact_pass();
    for (int layer = 0; layer < cfg_layers; layer++) begin
      for (int tile = 0; tile < TILES; tile++) load_defect[tile] = $urandom_range(1);
      for (int bit_index = 0; bit_index < DATA_BITS; bit_index++) load_erasure[bit_index] = $urandom_range(1);
      for (int tile = 0; tile < TILES; tile++) load_time_erasure[tile] = $urandom_range(1);
      load_valid = 1'b1;
      load_layer = 6'(layer);
      next_cycle();
    end
    contact_passes++;
    repeat (SETTLE) next_cycle();
  endtask

  task automatic peel_window();
    run_phase(`KUF_CMD_PEEL);
    if ($urandom_range(1) != 0) contact_pass();
    repeat ($urandom_range(6)) begin
      acc_valid = 1'b1;
      acc_op = ($urandom_range(1) != 0) ? `KUF_ACC_MARK : `KUF_ACC_READ_MARK;
      acc_layer = $urandom_range(cfg_layers - 1);
      acc_tile = $urandom_range(TILES - 1);
      next_cycle();
      repeat ($urandom_range(3)) next_cycle();
    end
    repeat (2 * SETTLE) next_cycle();
  endtask

  int unsigned seed = 1;
  int unsigned windows = 40;
  int unsigned steps;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("windows=%d", windows));
    void'($urandom(seed));
    repeat (8) next_cycle();
    rst_n = 1'b1;
    repeat (4) next_cycle();
    for (int window = 0; window < windows; window++) begin
      load_window();
      run_phase(`KUF_CMD_MERGE);
      maybe_rest();
      read_window();
      steps = 0;
      while (cpl_odd && steps < 40) begin
        run_phase(`KUF_CMD_GROW);
        maybe_rest();
        run_phase(`KUF_CMD_MERGE);
        maybe_rest();
        read_window();
        steps++;
      end
      peel_window();
    end
    $display("array random 3x3x4 (link slices %0d, seed %0d): %0d windows, %0d phases, %0d tokens, %0d contact passes, %0d long rests, %0d cycles",
             LINK_SLICES, seed, windows, phases, tokens, contact_passes, long_waits, cycle);
    $display("  longest activity after the last input %0d cycles (bound %0d), longest wait for a scan %0d cycles (bound %0d)",
             longest_active, dut.u_array_checker.COMPLETION_BOUND, longest_stall,
             dut.u_array_checker.SCAN_WAIT);
    $finish;
  end

endmodule
