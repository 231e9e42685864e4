// Phase sequencer
//
// One window basis at a time: wait for the write-back of the stream's previous
// window of that basis, and for the Z basis of a correlated window also for
// the commit unit's fold report, then LOAD, then MERGE and GROW until MERGE
// leaves no odd root, then PEEL and hand the access bus to the peeling engine.
// A phase ends once the completion root, the token root, the token split and
// every toggle still inside a tile pipeline have been quiet for CPL_DEPTH
// cycles (at least two), counted only from CMD_DEPTH + PIPE_DEPTH + CPL_DEPTH
// cycles after the last command or toggle, so quiet left over from the
// previous phase never counts.

`include "kuf_defs.vh"

module kuf_wm_sequencer #(
    parameter MAX_DISTANCE = `KUF_MAX_DISTANCE,
    parameter MAX_WINDOW   = `KUF_MAX_WINDOW,
    parameter CMD_DEPTH    = `KUF_SIZE_TREE_DEPTH(`KUF_MAX_DISTANCE),
    parameter PIPE_DEPTH   = `KUF_TILE_PIPE_DEPTH,
    parameter CPL_DEPTH    = `KUF_SIZE_TREE_DEPTH(`KUF_MAX_DISTANCE)
) (
    input wire clk,
    input wire rst_n,

    input  wire                          job_valid,
    output wire                          job_ready,
    input  wire [     `KUF_STREAM_W-1:0] job_stream,
    input  wire [        `KUF_SEQ_W-1:0] job_first_seq,
    input  wire [      `KUF_LAYER_W-1:0] job_layers,
    input  wire [      `KUF_LAYER_W-1:0] job_commit_layers,
    input  wire                          job_final,
    input  wire                          job_first_of_run,
    input  wire [       `KUF_DIST_W-1:0] job_distance,
    input  wire [      `KUF_BASIS_W-1:0] job_basis,
    input  wire                          job_codecap,
    input  wire                          job_erasure,
    input  wire                          job_leak,
    input  wire                          job_logical,
    input  wire                          job_corr,
    input  wire [`KUF_ALL_WEIGHTS_W-1:0] job_weights,
    output wire                          job_done,
    output wire [     `KUF_STREAM_W-1:0] job_done_stream,

    input  wire [2*`KUF_STREAMS-1:0] wb_pending,
    output wire                      issue_valid,
    output wire [ `KUF_STREAM_W-1:0] issue_stream,
    output wire [  `KUF_BASIS_W-1:0] issue_basis,
    output wire [  `KUF_LAYER_W-1:0] issue_commit_layers,
    output wire                      issue_last,

    output wire                                          loader_start,
    output wire [                     `KUF_STREAM_W-1:0] loader_stream,
    output wire [`KUF_SIZE_ROUND_SLOT_W(MAX_WINDOW)-1:0] loader_first_slot,
    output wire [                      `KUF_BASIS_W-1:0] loader_basis,
    output wire                                          loader_erasure,
    output wire                                          loader_leak,
    output wire                                          loader_codecap,
    output wire                                          loader_final,
    output wire                                          loader_marks,
    input  wire                                          loader_last,
    input  wire                                          marks_ready,

    output wire [         `KUF_DIST_W-1:0] cfg_distance,
    output wire [        `KUF_LAYER_W-1:0] cfg_layers,
    output wire [        `KUF_LAYER_W-1:0] cfg_commit_layers,
    output wire                            cfg_final,
    output wire                            cfg_time_edges,
    output wire                            cfg_basis,
    output wire [`KUF_CLASS_WEIGHTS_W-1:0] cfg_weights,
    output wire                            cmd_valid,
    output wire [          `KUF_CMD_W-1:0] cmd_code,

    input wire cpl_active,
    input wire cpl_odd,
    input wire token_valid,
    input wire token_busy,
    input wire toggle_valid,

    output wire peel_mode,
    output wire peel_start,
    input  wire peel_done,

    output wire                     desc_valid,
    input  wire                     desc_ready,
    output wire [`KUF_STREAM_W-1:0] desc_stream,
    output wire [ `KUF_BASIS_W-1:0] desc_basis,
    output wire                     desc_last_basis,
    output wire [   `KUF_SEQ_W-1:0] desc_first_seq,
    output wire [ `KUF_LAYER_W-1:0] desc_layers,
    output wire [ `KUF_LAYER_W-1:0] desc_commit_layers,
    output wire                     desc_final,
    output wire                     desc_first_of_run,
    output wire [  `KUF_DIST_W-1:0] desc_distance,
    output wire                     desc_logical,
    output wire                     desc_corr,

    output wire                        stat_window,
    output wire [`KUF_AXIL_DATA_W-1:0] stat_decode_cycles,
    output wire                        stat_grow_step,
    output wire                        phase_done,
    output wire                        wait_wb_clear
);

  // A tile first samples its odd flag on the second cycle of a phase, so the
  // flag reaches the root CMD_DEPTH + CPL_DEPTH + 3 cycles after the command,
  // one cycle after the holdoff. We wait for at least two quiet cycles to
  // cover it, because one-level trees would otherwise end MERGE on a stale flag.
  localparam HOLDOFF = CMD_DEPTH + PIPE_DEPTH + CPL_DEPTH;
  localparam QUIET_CYCLES = (CPL_DEPTH > 2) ? CPL_DEPTH : 2;
  localparam HOLDOFF_W = $clog2(HOLDOFF + 1);
  localparam QUIET_W = $clog2(QUIET_CYCLES + 1);
  localparam GAP_W = $clog2(PIPE_DEPTH + 1);
  localparam integer HOLDOFF_LAST = HOLDOFF - 1;
  localparam integer QUIET_COUNT = QUIET_CYCLES - 1;
  localparam integer GAP_COUNT = PIPE_DEPTH - 1;
  localparam [HOLDOFF_W-1:0] HOLDOFF_LOAD = HOLDOFF_LAST[HOLDOFF_W-1:0];
  localparam [QUIET_W-1:0] QUIET_LAST = QUIET_COUNT[QUIET_W-1:0];
  localparam [GAP_W-1:0] GAP_LOAD = GAP_COUNT[GAP_W-1:0];

  // The decode length saturates at 2^20 - 1 cycles, far beyond any window.
  localparam CYCLES_W = 20;

  // Sequencer states
  localparam STATE_W = 3;
  localparam ST_IDLE = 3'd0;
  localparam ST_WAIT_WB = 3'd1;
  localparam ST_LOAD = 3'd2;
  localparam ST_GAP = 3'd3;
  localparam ST_PHASE = 3'd4;
  localparam ST_DESC = 3'd5;
  localparam ST_PEEL = 3'd6;

  reg  [           STATE_W-1:0] state_reg;
  reg  [        `KUF_CMD_W-1:0] phase_reg;
  reg                           cmd_valid_reg;
  reg  [        `KUF_CMD_W-1:0] cmd_code_reg;
  reg                           issue_cmd;
  reg  [        `KUF_CMD_W-1:0] issue_code;
  reg  [         HOLDOFF_W-1:0] holdoff_reg;
  reg  [           QUIET_W-1:0] quiet_reg;
  reg  [             GAP_W-1:0] gap_reg;
  reg                           peel_mode_reg;
  reg                           peel_start_reg;
  reg                           job_done_reg;
  reg                           stat_window_reg;
  reg                           stat_grow_step_reg;
  reg  [          CYCLES_W-1:0] cycles_reg;
  reg  [          CYCLES_W-1:0] stat_cycles_reg;
  wire                          activity;
  wire                          phase_quiet;
  wire                          wb_clear;
  wire                          marks_needed;
  wire                          load_go;
  wire                          desc_taken;

  // Window being decoded
  reg  [     `KUF_STREAM_W-1:0] stream_reg;
  reg  [        `KUF_SEQ_W-1:0] first_seq_reg;
  reg  [      `KUF_LAYER_W-1:0] layers_reg;
  reg  [      `KUF_LAYER_W-1:0] commit_layers_reg;
  reg                           final_reg;
  reg                           first_of_run_reg;
  reg  [       `KUF_DIST_W-1:0] distance_reg;
  reg  [      `KUF_BASIS_W-1:0] basis_reg;
  reg                           last_basis_reg;
  reg                           codecap_reg;
  reg                           erasure_reg;
  reg                           leak_reg;
  reg                           logical_reg;
  reg                           corr_reg;
  reg  [`KUF_ALL_WEIGHTS_W-1:0] weights_reg;

  // Completion rule
  assign activity = cpl_active || token_valid || token_busy || toggle_valid || cmd_valid_reg;
  assign phase_quiet = (holdoff_reg == {HOLDOFF_W{1'b0}}) && !activity && (quiet_reg == QUIET_LAST);
  assign phase_done = (state_reg == ST_PHASE) && phase_quiet;

  always @(posedge clk) begin
    if (!rst_n) begin
      holdoff_reg <= {HOLDOFF_W{1'b0}};
      quiet_reg   <= {QUIET_W{1'b0}};
    end else begin
      if (cmd_valid_reg || toggle_valid) begin
        holdoff_reg <= HOLDOFF_LOAD;
      end else if (holdoff_reg != {HOLDOFF_W{1'b0}}) begin
        holdoff_reg <= holdoff_reg - 1'b1;
      end
      if (activity || holdoff_reg != {HOLDOFF_W{1'b0}}) begin
        quiet_reg <= {QUIET_W{1'b0}};
      end else if (quiet_reg != QUIET_LAST) begin
        quiet_reg <= quiet_reg + 1'b1;
      end
    end
  end

  // Next command
  assign wb_clear     = !wb_pending[{stream_reg, basis_reg[0]}];
  assign marks_needed = corr_reg && (basis_reg == `KUF_BASIS_Z);
  assign load_go      = wb_clear && (!marks_needed || marks_ready);
  assign desc_taken   = (state_reg == ST_DESC) && desc_ready;

  always @(*) begin
    issue_cmd  = 1'b0;
    issue_code = `KUF_CMD_NOP;
    case (state_reg)
      ST_WAIT_WB: begin
        if (load_go) begin
          issue_cmd  = 1'b1;
          issue_code = `KUF_CMD_LOAD;
        end
      end
      ST_GAP: begin
        if (gap_reg == {GAP_W{1'b0}}) begin
          issue_cmd  = 1'b1;
          issue_code = `KUF_CMD_MERGE;
        end
      end
      ST_PHASE: begin
        if (phase_quiet) begin
          case (phase_reg)
            `KUF_CMD_MERGE: begin
              issue_cmd  = 1'b1;
              issue_code = cpl_odd ? `KUF_CMD_GROW : `KUF_CMD_PEEL;
            end
            `KUF_CMD_GROW: begin
              issue_cmd  = 1'b1;
              issue_code = `KUF_CMD_MERGE;
            end
            default: begin
              issue_cmd = 1'b0;
            end
          endcase
        end
      end
      default: begin
        issue_cmd = 1'b0;
      end
    endcase
  end

  // State
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      phase_reg <= `KUF_CMD_NOP;
      cmd_valid_reg <= 1'b0;
      cmd_code_reg <= `KUF_CMD_NOP;
      peel_mode_reg <= 1'b0;
      peel_start_reg <= 1'b0;
      job_done_reg <= 1'b0;
      stat_window_reg <= 1'b0;
      stat_grow_step_reg <= 1'b0;
      gap_reg <= {GAP_W{1'b0}};
    end else begin
      cmd_valid_reg <= issue_cmd;
      cmd_code_reg <= issue_code;
      peel_start_reg <= desc_taken;
      job_done_reg <= 1'b0;
      stat_window_reg <= 1'b0;
      stat_grow_step_reg <= issue_cmd && (issue_code == `KUF_CMD_GROW);
      if (issue_cmd) begin
        phase_reg <= issue_code;
      end
      case (state_reg)
        ST_IDLE: begin
          if (job_valid) begin
            state_reg <= ST_WAIT_WB;
          end
        end
        ST_WAIT_WB: begin
          if (load_go) begin
            state_reg <= ST_LOAD;
          end
        end
        ST_LOAD: begin
          if (loader_last) begin
            state_reg <= ST_GAP;
            gap_reg   <= GAP_LOAD;
          end
        end
        ST_GAP: begin
          if (gap_reg == {GAP_W{1'b0}}) begin
            state_reg <= ST_PHASE;
          end else begin
            gap_reg <= gap_reg - 1'b1;
          end
        end
        ST_PHASE: begin
          if (phase_quiet && phase_reg == `KUF_CMD_PEEL) begin
            state_reg <= ST_DESC;
          end
        end
        ST_DESC: begin
          if (desc_ready) begin
            state_reg <= ST_PEEL;
            peel_mode_reg <= 1'b1;
          end
        end
        ST_PEEL: begin
          if (peel_done) begin
            peel_mode_reg   <= 1'b0;
            stat_window_reg <= 1'b1;
            if (last_basis_reg) begin
              state_reg <= ST_IDLE;
              job_done_reg <= 1'b1;
            end else begin
              state_reg <= ST_WAIT_WB;
            end
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // Window registers
  always @(posedge clk) begin
    if (!rst_n) begin
      stream_reg <= {`KUF_STREAM_W{1'b0}};
      basis_reg <= `KUF_BASIS_X;
      last_basis_reg <= 1'b1;
      distance_reg <= MAX_DISTANCE[`KUF_DIST_W-1:0];
      layers_reg <= {`KUF_LAYER_W{1'b0}};
      commit_layers_reg <= {`KUF_LAYER_W{1'b0}};
      final_reg <= 1'b0;
      codecap_reg <= 1'b0;
      corr_reg <= 1'b0;
      weights_reg <= {(2 * `KUF_CLASSES) {`KUF_WEIGHT_UNIT}};
    end else if (state_reg == ST_IDLE && job_valid) begin
      stream_reg <= job_stream;
      basis_reg <= (job_basis == `KUF_BASIS_Z) ? `KUF_BASIS_Z : `KUF_BASIS_X;
      last_basis_reg <= (job_basis != `KUF_BASIS_BOTH);
      distance_reg <= job_distance;
      layers_reg <= job_layers;
      commit_layers_reg <= job_commit_layers;
      final_reg <= job_final;
      codecap_reg <= job_codecap;
      // The register block refuses CORR without basis both. Gating it here as
      // well keeps a single-basis window from waiting for a fold report.
      corr_reg <= job_corr && (job_basis == `KUF_BASIS_BOTH);
      weights_reg <= job_weights;
    end else if (state_reg == ST_PEEL && peel_done && !last_basis_reg) begin
      basis_reg <= `KUF_BASIS_Z;
      last_basis_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_IDLE && job_valid) begin
      first_seq_reg <= job_first_seq;
      first_of_run_reg <= job_first_of_run;
      erasure_reg <= job_erasure;
      leak_reg <= job_leak;
      logical_reg <= job_logical;
    end
  end

  // Decode length from the LOAD command to the last correction
  always @(posedge clk) begin
    if (!rst_n) begin
      cycles_reg <= {CYCLES_W{1'b0}};
      stat_cycles_reg <= {CYCLES_W{1'b0}};
    end else begin
      if (cmd_valid_reg && cmd_code_reg == `KUF_CMD_LOAD) begin
        cycles_reg <= {{(CYCLES_W - 1) {1'b0}}, 1'b1};
      end else if (cycles_reg != {CYCLES_W{1'b1}}) begin
        cycles_reg <= cycles_reg + 1'b1;
      end
      if (state_reg == ST_PEEL && peel_done) begin
        stat_cycles_reg <= cycles_reg;
      end
    end
  end

  // Outputs
  assign job_ready = (state_reg == ST_IDLE);
  assign job_done = job_done_reg;
  assign job_done_stream = stream_reg;

  assign issue_valid = desc_taken;
  assign issue_stream = stream_reg;
  assign issue_basis = basis_reg;
  assign issue_commit_layers = commit_layers_reg;
  assign issue_last = last_basis_reg;

  assign loader_start = (state_reg == ST_WAIT_WB) && load_go;
  assign loader_stream = stream_reg;
  assign loader_first_slot = first_seq_reg[`KUF_SIZE_ROUND_SLOT_W(MAX_WINDOW)-1:0];
  assign loader_basis = basis_reg;
  assign loader_erasure = erasure_reg;
  assign loader_leak = leak_reg;
  assign loader_codecap = codecap_reg;
  assign loader_final = final_reg;
  assign loader_marks = marks_needed;

  assign cfg_distance = distance_reg;
  assign cfg_layers = layers_reg;
  assign cfg_commit_layers = commit_layers_reg;
  assign cfg_final = final_reg;
  assign cfg_time_edges = !codecap_reg;
  assign cfg_basis = basis_reg[0];
  assign cfg_weights = basis_reg[0] ? weights_reg[`KUF_ALL_WEIGHTS_W-1:`KUF_CLASS_WEIGHTS_W] :
                                      weights_reg[`KUF_CLASS_WEIGHTS_W-1:0];
  assign cmd_valid = cmd_valid_reg;
  assign cmd_code = cmd_code_reg;

  assign peel_mode = peel_mode_reg;
  assign peel_start = peel_start_reg;

  assign desc_valid = (state_reg == ST_DESC);
  assign desc_stream = stream_reg;
  assign desc_basis = basis_reg;
  assign desc_last_basis = last_basis_reg;
  assign desc_first_seq = first_seq_reg;
  assign desc_layers = layers_reg;
  assign desc_commit_layers = commit_layers_reg;
  assign desc_final = final_reg;
  assign desc_first_of_run = first_of_run_reg;
  assign desc_distance = distance_reg;
  assign desc_logical = logical_reg;
  assign desc_corr = corr_reg;

  assign stat_window = stat_window_reg;
  assign stat_decode_cycles = {{(`KUF_AXIL_DATA_W - CYCLES_W) {1'b0}}, stat_cycles_reg};
  assign stat_grow_step = stat_grow_step_reg;
  assign wait_wb_clear = (state_reg == ST_WAIT_WB) && wb_clear;

endmodule
