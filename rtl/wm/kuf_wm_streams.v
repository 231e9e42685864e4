// Stream bookkeeping and window selection
//
// Round notices and end marks pass a two-stage pipeline: the first stage reads
// the epoch table for a run's first round and computes its stagger, the second
// stores the round's epoch and stagger in a small slot RAM and counts it. The
// selector visits the streams in turn, snapshots a stream's count and end-of-run
// bits from its commit pointer, and turns a ready window into a job. Write-back
// completions free the committed rounds once the last basis is back. An epoch
// stays in use until the newest round carrying it on each stream is sent.

`include "kuf_defs.vh"

module kuf_wm_streams #(
    parameter MAX_WINDOW = `KUF_MAX_WINDOW
) (
    input wire clk,
    input wire rst_n,

    input wire                     rnd_valid,
    input wire [`KUF_STREAM_W-1:0] rnd_stream,
    input wire                     rnd_eor,
    input wire [ `KUF_EPOCH_W-1:0] rnd_epoch,
    input wire                     eor_mark_valid,
    input wire [`KUF_STREAM_W-1:0] eor_mark_stream,

    output reg  [      `KUF_EPOCH_W-1:0] epoch_sel,
    input  wire [       `KUF_DIST_W-1:0] epoch_distance,
    input  wire [      `KUF_LAYER_W-1:0] epoch_window,
    input  wire [      `KUF_BASIS_W-1:0] epoch_basis,
    input  wire                          epoch_codecap,
    input  wire                          epoch_erasure,
    input  wire                          epoch_leak,
    input  wire                          epoch_logical,
    input  wire                          epoch_corr,
    input  wire [`KUF_ALL_WEIGHTS_W-1:0] epoch_weights,
    output wire [       `KUF_EPOCHS-1:0] epoch_in_use,

    input wire                     sent_valid,
    input wire [`KUF_STREAM_W-1:0] sent_stream,
    // Rounds are told apart by the low ROUND_W bits of their sequence number.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [   `KUF_SEQ_W-1:0] sent_seq,
    /* verilator lint_on UNUSEDSIGNAL */

    input  wire [         `KUF_AXIL_DATA_W-1:0] round_period,
    input  wire [             `KUF_LAYER_W-1:0] newest_window,
    output wire [`KUF_STREAMS*`KUF_LAYER_W-1:0] stagger_k,

    input  wire                     wb_done,
    input  wire [`KUF_STREAM_W-1:0] wb_done_stream,
    input  wire [ `KUF_BASIS_W-1:0] wb_done_basis,
    output wire                     rel_valid,
    output wire [`KUF_STREAM_W-1:0] rel_stream,
    output wire [ `KUF_LAYER_W-1:0] rel_count,

    input  wire                      issue_valid,
    input  wire [ `KUF_STREAM_W-1:0] issue_stream,
    input  wire [  `KUF_BASIS_W-1:0] issue_basis,
    input  wire [  `KUF_LAYER_W-1:0] issue_commit_layers,
    input  wire                      issue_last,
    output wire [2*`KUF_STREAMS-1:0] wb_pending,

    output wire                          job_valid,
    input  wire                          job_ready,
    output wire [     `KUF_STREAM_W-1:0] job_stream,
    output wire [        `KUF_SEQ_W-1:0] job_first_seq,
    output wire [      `KUF_LAYER_W-1:0] job_layers,
    output wire [      `KUF_LAYER_W-1:0] job_commit_layers,
    output wire                          job_final,
    output wire                          job_first_of_run,
    output wire [       `KUF_DIST_W-1:0] job_distance,
    output wire [      `KUF_BASIS_W-1:0] job_basis,
    output wire                          job_codecap,
    output wire                          job_erasure,
    output wire                          job_leak,
    output wire                          job_logical,
    output wire                          job_corr,
    output wire [`KUF_ALL_WEIGHTS_W-1:0] job_weights,
    input  wire                          job_done,
    input  wire [     `KUF_STREAM_W-1:0] job_done_stream
);

  localparam STREAMS = `KUF_STREAMS;
  localparam EPOCHS = `KUF_EPOCHS;
  localparam LAYER_W = `KUF_LAYER_W;
  localparam BUF_ADDR_W = `KUF_SIZE_BUF_ADDR_W(MAX_WINDOW);
  localparam SLOT_W = `KUF_SIZE_ROUND_SLOT_W(MAX_WINDOW);
  localparam SLOTS = `KUF_SIZE_ROUND_SLOTS(MAX_WINDOW);
  localparam COUNT_W = LAYER_W + 1;
  // A stream has at most its slots and one window's commit rounds noticed and
  // unsent, fewer than twice its slots, so the sign of a ROUND_W-bit difference
  // tells a sent round from an unsent one.
  localparam ROUND_W = SLOT_W + 2;
  localparam USE_ENTRIES = STREAMS * EPOCHS;
  localparam META_W = `KUF_EPOCH_W + LAYER_W;
  localparam WIN_MAX = MAX_WINDOW;

  // Selector states
  localparam SEL_STATE_W = 2;
  localparam SEL_READ = 2'd0;
  localparam SEL_EPOCH = 2'd1;
  localparam SEL_SEARCH = 2'd2;
  localparam SEL_DECIDE = 2'd3;

  // Per-stream state
  reg     [        `KUF_SEQ_W-1:0] pointer_reg           [    0:STREAMS-1];
  reg     [           COUNT_W-1:0] count_reg             [    0:STREAMS-1];
  reg     [             SLOTS-1:0] eor_reg               [    0:STREAMS-1];
  reg     [           LAYER_W-1:0] stagger_reg           [    0:STREAMS-1];
  reg     [           STREAMS-1:0] next_start_reg;
  reg     [           STREAMS-1:0] run_fresh_reg;
  reg     [           STREAMS-1:0] in_sequencer_reg;

  // Notice pipeline
  reg                              p1_rnd_valid_reg;
  reg     [     `KUF_STREAM_W-1:0] p1_rnd_stream_reg;
  reg                              p1_rnd_eor_reg;
  reg     [      `KUF_EPOCH_W-1:0] p1_rnd_epoch_reg;
  reg                              p1_mark_valid_reg;
  reg     [     `KUF_STREAM_W-1:0] p1_mark_stream_reg;
  reg                              p2_rnd_valid_reg;
  reg     [     `KUF_STREAM_W-1:0] p2_rnd_stream_reg;
  reg                              p2_rnd_eor_reg;
  reg     [      `KUF_EPOCH_W-1:0] p2_rnd_epoch_reg;
  reg                              p2_start_reg;
  reg     [           LAYER_W-1:0] p2_stagger_reg;
  reg                              p2_mark_valid_reg;
  reg     [     `KUF_STREAM_W-1:0] p2_mark_stream_reg;
  wire                             p1_start;
  wire    [           LAYER_W-1:0] p1_stagger;

  // Write-back tracking
  reg     [         2*STREAMS-1:0] wb_pending_reg;
  reg     [         2*STREAMS-1:0] record_last_reg;
  reg     [           LAYER_W-1:0] record_count_reg      [  0:2*STREAMS-1];
  reg                              rel_valid_reg;
  reg     [     `KUF_STREAM_W-1:0] rel_stream_reg;
  reg     [           LAYER_W-1:0] rel_count_reg;
  reg                              done_valid_reg;
  reg     [                   2:0] done_index_reg;
  wire    [                   2:0] done_index;
  wire                             release_now;
  wire    [           LAYER_W-1:0] release_count;
  wire    [                   2:0] issue_index;

  // Selector
  reg     [       SEL_STATE_W-1:0] sel_state_reg;
  reg     [     `KUF_STREAM_W-1:0] cand_reg;
  reg     [           COUNT_W-1:0] snap_count_reg;
  reg     [        `KUF_SEQ_W-1:0] snap_pointer_reg;
  reg                              snap_fresh_reg;
  reg     [           WIN_MAX-1:0] snap_eor_reg;
  reg     [           LAYER_W-1:0] sel_window_len_reg;
  reg     [           LAYER_W-1:0] sel_commit_len_reg;
  reg     [           LAYER_W-1:0] sel_limit_reg;
  reg     [       `KUF_DIST_W-1:0] sel_distance_reg;
  reg     [      `KUF_BASIS_W-1:0] sel_basis_reg;
  reg                              sel_codecap_reg;
  reg                              sel_erasure_reg;
  reg                              sel_leak_reg;
  reg                              sel_logical_reg;
  reg                              sel_corr_reg;
  reg     [`KUF_ALL_WEIGHTS_W-1:0] sel_weights_reg;
  reg                              sel_found_reg;
  reg     [           LAYER_W-1:0] sel_first_eor_reg;
  wire                             sel_read;
  wire                             sel_skip;
  wire                             sel_epoch_go;
  reg     [           WIN_MAX-1:0] eor_window;
  wire    [      `KUF_EPOCH_W-1:0] meta_epoch;
  wire    [           LAYER_W-1:0] meta_stagger;
  wire    [           LAYER_W-1:0] half_window;
  wire    [           LAYER_W-1:0] stagger_use;
  wire    [           LAYER_W-1:0] window_len;
  wire    [           LAYER_W-1:0] commit_len;
  reg     [           WIN_MAX-1:0] limit_mask;
  reg                              search_found;
  reg     [           LAYER_W-1:0] search_first;
  wire                             sel_ready;
  wire                             sel_eligible;
  wire                             sel_take;
  wire    [           LAYER_W-1:0] take_layers;
  wire    [           LAYER_W-1:0] take_commit;
  wire                             take_final;

  // Epoch use
  reg     [           ROUND_W-1:0] sent_next_reg         [    0:STREAMS-1];
  reg     [           ROUND_W-1:0] newest_reg            [0:USE_ENTRIES-1];
  reg     [       USE_ENTRIES-1:0] newest_valid_reg;
  reg     [            EPOCHS-1:0] epoch_in_use_reg;
  reg     [       USE_ENTRIES-1:0] newest_unsent;
  reg     [            EPOCHS-1:0] in_use_next;
  reg     [           ROUND_W-1:0] newest_lead;
  wire    [           ROUND_W-1:0] new_round;
  wire    [       USE_ENTRIES-1:0] new_entry;

  // Job register
  reg                              job_valid_reg;
  reg     [     `KUF_STREAM_W-1:0] job_stream_reg;
  reg     [        `KUF_SEQ_W-1:0] job_first_seq_reg;
  reg     [           LAYER_W-1:0] job_layers_reg;
  reg     [           LAYER_W-1:0] job_commit_layers_reg;
  reg                              job_final_reg;
  reg                              job_first_of_run_reg;
  reg     [       `KUF_DIST_W-1:0] job_distance_reg;
  reg     [      `KUF_BASIS_W-1:0] job_basis_reg;
  reg                              job_codecap_reg;
  reg                              job_erasure_reg;
  reg                              job_leak_reg;
  reg                              job_logical_reg;
  reg                              job_corr_reg;
  reg     [`KUF_ALL_WEIGHTS_W-1:0] job_weights_reg;

  // Slot RAM
  wire                             meta_ce;
  wire                             meta_we;
  wire    [        BUF_ADDR_W-1:0] meta_addr;
  wire    [            META_W-1:0] meta_wdata;
  wire    [            META_W-1:0] meta_rdata;
  wire    [            SLOT_W-1:0] new_slot;

  integer                          s;
  integer                          i;
  integer                          j;
  integer                          k;

  // Notice stage 1: stagger of a run's first round
  always @(posedge clk) begin
    if (!rst_n) begin
      p1_rnd_valid_reg  <= 1'b0;
      p1_mark_valid_reg <= 1'b0;
    end else begin
      p1_rnd_valid_reg  <= rnd_valid;
      p1_mark_valid_reg <= eor_mark_valid;
    end
  end

  always @(posedge clk) begin
    p1_rnd_stream_reg <= rnd_stream;
    p1_rnd_eor_reg <= rnd_eor;
    p1_rnd_epoch_reg <= rnd_epoch;
    p1_mark_stream_reg <= eor_mark_stream;
  end

  assign p1_start = p1_rnd_valid_reg && next_start_reg[p1_rnd_stream_reg];

  always @(*) begin
    if (p1_start) begin
      epoch_sel = p1_rnd_epoch_reg;
    end else if (sel_state_reg == SEL_EPOCH) begin
      epoch_sel = meta_epoch;
    end else begin
      epoch_sel = {`KUF_EPOCH_W{1'b0}};
    end
  end

  kuf_wm_stagger u_stagger (
      .clk          (clk),
      .rst_n        (rst_n),
      .round_period (round_period),
      .newest_window(newest_window),
      .stream       (p1_rnd_stream_reg),
      .window       (epoch_window),
      .offset       (p1_stagger)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      next_start_reg <= {STREAMS{1'b1}};
    end else begin
      if (p1_rnd_valid_reg) begin
        next_start_reg[p1_rnd_stream_reg] <= p1_rnd_eor_reg;
      end
      if (p1_mark_valid_reg) begin
        next_start_reg[p1_mark_stream_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      p2_rnd_valid_reg  <= 1'b0;
      p2_mark_valid_reg <= 1'b0;
    end else begin
      p2_rnd_valid_reg  <= p1_rnd_valid_reg;
      p2_mark_valid_reg <= p1_mark_valid_reg;
    end
  end

  always @(posedge clk) begin
    p2_rnd_stream_reg <= p1_rnd_stream_reg;
    p2_rnd_eor_reg <= p1_rnd_eor_reg;
    p2_rnd_epoch_reg <= p1_rnd_epoch_reg;
    p2_start_reg <= p1_start;
    p2_stagger_reg <= p1_start ? p1_stagger : {LAYER_W{1'b0}};
    p2_mark_stream_reg <= p1_mark_stream_reg;
  end

  // Notice stage 2: store and count
  assign new_slot = pointer_reg[p2_rnd_stream_reg][SLOT_W-1:0] +
                    count_reg[p2_rnd_stream_reg][SLOT_W-1:0];
  assign meta_ce = p2_rnd_valid_reg || sel_read;
  assign meta_we = p2_rnd_valid_reg;
  assign meta_addr = p2_rnd_valid_reg ? {p2_rnd_stream_reg, new_slot} :
                                        {cand_reg, pointer_reg[cand_reg][SLOT_W-1:0]};
  assign meta_wdata = {p2_rnd_epoch_reg, p2_stagger_reg};

  kuf_ram_sp #(
      .DEPTH(`KUF_SIZE_BUF_ROWS(MAX_WINDOW)),
      .WIDTH(META_W)
  ) u_slot_ram (
      .clk  (clk),
      .ce   (meta_ce),
      .we   (meta_we),
      .addr (meta_addr),
      .wdata(meta_wdata),
      .rdata(meta_rdata)
  );

  assign meta_epoch   = meta_rdata[META_W-1:LAYER_W];
  assign meta_stagger = meta_rdata[LAYER_W-1:0];

  // Pointer, count, end-of-run bits
  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < STREAMS; s = s + 1) begin
        pointer_reg[s] <= {`KUF_SEQ_W{1'b0}};
        count_reg[s]   <= {COUNT_W{1'b0}};
        stagger_reg[s] <= {LAYER_W{1'b0}};
      end
      run_fresh_reg <= {STREAMS{1'b1}};
    end else begin
      for (s = 0; s < STREAMS; s = s + 1) begin
        count_reg[s] <= count_reg[s] +
            {{(COUNT_W - 1) {1'b0}}, p2_rnd_valid_reg && p2_rnd_stream_reg == s[`KUF_STREAM_W-1:0]} -
            ((sel_take && cand_reg == s[`KUF_STREAM_W-1:0]) ? {1'b0, take_commit} :
                                                              {COUNT_W{1'b0}});
      end
      if (sel_take) begin
        pointer_reg[cand_reg] <= snap_pointer_reg + {{(`KUF_SEQ_W - LAYER_W) {1'b0}}, take_commit};
        run_fresh_reg[cand_reg] <= take_final;
      end
      if (p2_rnd_valid_reg && p2_start_reg) begin
        stagger_reg[p2_rnd_stream_reg] <= p2_stagger_reg;
      end
    end
  end

  // A mark on the same stream as a notice in the same cycle lands on the new round.
  always @(posedge clk) begin
    if (p2_rnd_valid_reg) begin
      eor_reg[p2_rnd_stream_reg][new_slot] <= p2_rnd_eor_reg;
    end
    if (p2_mark_valid_reg) begin
      if (p2_rnd_valid_reg && p2_rnd_stream_reg == p2_mark_stream_reg) begin
        eor_reg[p2_mark_stream_reg][new_slot] <= 1'b1;
      end else if (count_reg[p2_mark_stream_reg] != {COUNT_W{1'b0}}) begin
        eor_reg[p2_mark_stream_reg][pointer_reg[p2_mark_stream_reg][SLOT_W-1:0] +
                                    count_reg[p2_mark_stream_reg][SLOT_W-1:0] -
                                    1'b1] <= 1'b1;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < STREAMS; g = g + 1) begin : g_stagger
      assign stagger_k[g*LAYER_W+:LAYER_W] = stagger_reg[g];
    end
  endgenerate

  // Write-back completions are registered before the release lookup.
  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
      done_index_reg <= 3'd0;
    end else begin
      done_valid_reg <= wb_done;
      done_index_reg <= {wb_done_stream, wb_done_basis == `KUF_BASIS_Z};
    end
  end

  // Release lookup
  assign done_index = done_index_reg;
  assign release_now = done_valid_reg && record_last_reg[done_index];
  assign release_count = record_count_reg[done_index];

  // Epoch use: per stream and epoch the newest noticed round, unsent while it
  // is not behind the stream's sent pointer. A passed entry is cleared so that
  // the wrap of the round count cannot bring it back.
  assign new_round = pointer_reg[p2_rnd_stream_reg][ROUND_W-1:0] +
      {{(ROUND_W - SLOT_W - 1) {1'b0}}, count_reg[p2_rnd_stream_reg][SLOT_W:0]};
  assign new_entry = p2_rnd_valid_reg ?
      {{(USE_ENTRIES - 1) {1'b0}}, 1'b1} << {p2_rnd_stream_reg, p2_rnd_epoch_reg} :
      {USE_ENTRIES{1'b0}};

  always @(*) begin
    for (j = 0; j < STREAMS; j = j + 1) begin
      for (k = 0; k < EPOCHS; k = k + 1) begin
        newest_lead = newest_reg[j*EPOCHS+k] - sent_next_reg[j];
        newest_unsent[j*EPOCHS+k] = newest_valid_reg[j*EPOCHS+k] && !newest_lead[ROUND_W-1];
      end
    end
    for (k = 0; k < EPOCHS; k = k + 1) begin
      in_use_next[k] = (rnd_valid && rnd_epoch == k[`KUF_EPOCH_W-1:0]) ||
                       (p1_rnd_valid_reg && p1_rnd_epoch_reg == k[`KUF_EPOCH_W-1:0]) ||
                       (p2_rnd_valid_reg && p2_rnd_epoch_reg == k[`KUF_EPOCH_W-1:0]);
      for (j = 0; j < STREAMS; j = j + 1) begin
        in_use_next[k] = in_use_next[k] || newest_unsent[j*EPOCHS+k];
      end
    end
  end

  always @(posedge clk) begin
    if (p2_rnd_valid_reg) begin
      newest_reg[{p2_rnd_stream_reg, p2_rnd_epoch_reg}] <= new_round;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < STREAMS; s = s + 1) begin
        sent_next_reg[s] <= {ROUND_W{1'b0}};
      end
      newest_valid_reg <= {USE_ENTRIES{1'b0}};
      epoch_in_use_reg <= {EPOCHS{1'b0}};
    end else begin
      if (sent_valid) begin
        sent_next_reg[sent_stream] <= sent_seq[ROUND_W-1:0] + 1'b1;
      end
      newest_valid_reg <= new_entry | (newest_valid_reg & newest_unsent);
      epoch_in_use_reg <= in_use_next;
    end
  end

  assign epoch_in_use = epoch_in_use_reg;

  // Write-back records and release
  assign issue_index  = {issue_stream, issue_basis == `KUF_BASIS_Z};

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_pending_reg  <= {2 * STREAMS{1'b0}};
      record_last_reg <= {2 * STREAMS{1'b0}};
      rel_valid_reg   <= 1'b0;
      rel_stream_reg  <= {`KUF_STREAM_W{1'b0}};
      rel_count_reg   <= {LAYER_W{1'b0}};
    end else begin
      if (done_valid_reg) begin
        wb_pending_reg[done_index] <= 1'b0;
      end
      if (issue_valid) begin
        wb_pending_reg[issue_index]  <= 1'b1;
        record_last_reg[issue_index] <= issue_last;
      end
      rel_valid_reg <= release_now;
      if (release_now) begin
        rel_stream_reg <= done_index[2:1];
        rel_count_reg  <= release_count;
      end
    end
  end

  always @(posedge clk) begin
    if (issue_valid) begin
      record_count_reg[issue_index] <= issue_commit_layers;
    end
  end

  assign wb_pending = wb_pending_reg;
  assign rel_valid = rel_valid_reg;
  assign rel_stream = rel_stream_reg;
  assign rel_count = rel_count_reg;

  // Selector: snapshot
  assign sel_read = (sel_state_reg == SEL_READ) && !job_valid_reg && !p2_rnd_valid_reg &&
                    (count_reg[cand_reg] != {COUNT_W{1'b0}});
  assign sel_skip = (sel_state_reg == SEL_READ) && !job_valid_reg &&
                    (count_reg[cand_reg] == {COUNT_W{1'b0}});
  always @(*) begin
    for (i = 0; i < WIN_MAX; i = i + 1) begin
      eor_window[i] = eor_reg[cand_reg][pointer_reg[cand_reg][SLOT_W-1:0]+i[SLOT_W-1:0]];
    end
  end

  always @(posedge clk) begin
    if (sel_read) begin
      snap_count_reg <= count_reg[cand_reg];
      snap_pointer_reg <= pointer_reg[cand_reg];
      snap_fresh_reg <= run_fresh_reg[cand_reg];
      snap_eor_reg <= eor_window;
    end
  end

  // Selector: epoch and window size
  assign sel_epoch_go = (sel_state_reg == SEL_EPOCH) && !p1_start;
  assign half_window  = {1'b0, epoch_window[LAYER_W-1:1]};
  assign stagger_use  = snap_fresh_reg ? meta_stagger : {LAYER_W{1'b0}};
  assign window_len   = epoch_window - stagger_use;
  assign commit_len   = half_window - stagger_use;

  always @(posedge clk) begin
    if (sel_epoch_go) begin
      sel_window_len_reg <= window_len;
      sel_commit_len_reg <= commit_len;
      sel_limit_reg <= ({1'b0, window_len} < snap_count_reg) ? window_len :
                                                              snap_count_reg[LAYER_W-1:0];
      sel_distance_reg <= epoch_distance;
      sel_basis_reg <= epoch_basis;
      sel_codecap_reg <= epoch_codecap;
      sel_erasure_reg <= epoch_erasure;
      sel_leak_reg <= epoch_leak;
      sel_logical_reg <= epoch_logical;
      sel_corr_reg <= epoch_corr;
      sel_weights_reg <= epoch_weights;
    end
  end

  // Selector: length up to the first end of run inside the window
  always @(*) begin
    for (i = 0; i < WIN_MAX; i = i + 1) begin
      limit_mask[i] = (i[LAYER_W-1:0] < sel_limit_reg);
    end
    search_found = 1'b0;
    search_first = {LAYER_W{1'b0}};
    for (i = WIN_MAX - 1; i >= 0; i = i - 1) begin
      if (snap_eor_reg[i] && limit_mask[i]) begin
        search_found = 1'b1;
        search_first = i[LAYER_W-1:0] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (sel_state_reg == SEL_SEARCH) begin
      sel_found_reg <= search_found;
      sel_first_eor_reg <= search_first;
    end
  end

  // Selector: decide
  assign sel_ready = sel_found_reg || (snap_count_reg >= {1'b0, sel_window_len_reg});
  assign sel_eligible = !in_sequencer_reg[cand_reg] &&
      !wb_pending_reg[{cand_reg, (sel_basis_reg == `KUF_BASIS_Z)}];
  assign sel_take = (sel_state_reg == SEL_DECIDE) && sel_ready && sel_eligible;
  assign take_final = sel_found_reg;
  assign take_layers = sel_found_reg ? sel_first_eor_reg : sel_window_len_reg;
  assign take_commit = sel_found_reg ? sel_first_eor_reg : sel_commit_len_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sel_state_reg <= SEL_READ;
      cand_reg <= {`KUF_STREAM_W{1'b0}};
    end else begin
      case (sel_state_reg)
        SEL_READ: begin
          if (sel_read) begin
            sel_state_reg <= SEL_EPOCH;
          end else if (sel_skip) begin
            cand_reg <= cand_reg + 1'b1;
          end
        end
        SEL_EPOCH: begin
          if (sel_epoch_go) begin
            sel_state_reg <= SEL_SEARCH;
          end
        end
        SEL_SEARCH: begin
          sel_state_reg <= SEL_DECIDE;
        end
        default: begin
          sel_state_reg <= SEL_READ;
          cand_reg <= cand_reg + 1'b1;
        end
      endcase
    end
  end

  // Job register
  always @(posedge clk) begin
    if (!rst_n) begin
      job_valid_reg <= 1'b0;
      in_sequencer_reg <= {STREAMS{1'b0}};
    end else begin
      if (job_valid_reg && job_ready) begin
        job_valid_reg <= 1'b0;
      end else if (sel_take) begin
        job_valid_reg <= 1'b1;
      end
      if (job_done) begin
        in_sequencer_reg[job_done_stream] <= 1'b0;
      end
      if (sel_take) begin
        in_sequencer_reg[cand_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (sel_take) begin
      job_stream_reg <= cand_reg;
      job_first_seq_reg <= snap_pointer_reg;
      job_layers_reg <= take_layers;
      job_commit_layers_reg <= take_commit;
      job_final_reg <= take_final;
      job_first_of_run_reg <= snap_fresh_reg;
      job_distance_reg <= sel_distance_reg;
      job_basis_reg <= sel_basis_reg;
      job_codecap_reg <= sel_codecap_reg;
      job_erasure_reg <= sel_erasure_reg;
      job_leak_reg <= sel_leak_reg;
      job_logical_reg <= sel_logical_reg;
      job_corr_reg <= sel_corr_reg;
      job_weights_reg <= sel_weights_reg;
    end
  end

  assign job_valid = job_valid_reg;
  assign job_stream = job_stream_reg;
  assign job_first_seq = job_first_seq_reg;
  assign job_layers = job_layers_reg;
  assign job_commit_layers = job_commit_layers_reg;
  assign job_final = job_final_reg;
  assign job_first_of_run = job_first_of_run_reg;
  assign job_distance = job_distance_reg;
  assign job_basis = job_basis_reg;
  assign job_codecap = job_codecap_reg;
  assign job_erasure = job_erasure_reg;
  assign job_leak = job_leak_reg;
  assign job_logical = job_logical_reg;
  assign job_corr = job_corr_reg;
  assign job_weights = job_weights_reg;

endmodule
