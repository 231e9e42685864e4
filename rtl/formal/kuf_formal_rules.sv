// Input rules of the window manager, shared by the formal harnesses

`include "kuf_defs.vh"

module kuf_formal_rules #(
    parameter LAYERS = 4,
    parameter TILES  = 9
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [  `KUF_DIST_W-1:0] cfg_distance,
    input  wire [ `KUF_LAYER_W-1:0] cfg_layers,
    input  wire [ `KUF_LAYER_W-1:0] cfg_commit_layers,
    input  wire                     cfg_final,
    input  wire                     cfg_time_edges,
    input  wire                     cfg_basis,
    input  wire [`KUF_CLASS_WEIGHTS_W-1:0] cfg_weights,
    input  wire                     cmd_valid,
    input  wire [   `KUF_CMD_W-1:0] cmd_code,
    input  wire                     load_valid,
    input  wire [ `KUF_LAYER_W-1:0] load_layer,
    input  wire                     acc_valid,
    input  wire [`KUF_ACC_OP_W-1:0] acc_op,
    input  wire [ `KUF_LAYER_W-1:0] acc_layer,
    input  wire [  `KUF_TILE_W-1:0] acc_tile,
    input  wire                     phase_over,
    output reg                      past_valid
);

  // Reset in the first cycle only
  reg started = 1'b0;

  initial past_valid = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    past_valid <= started;
  end

  always @* begin
    assume (rst_n == started);
  end

  // Fixed, legal configuration
  reg [`KUF_DIST_W-1:0] distance_reg;
  reg [`KUF_LAYER_W-1:0] layers_reg;
  reg [`KUF_LAYER_W-1:0] commit_reg;
  reg final_reg;
  reg time_reg;

  always @(posedge clk) begin
    distance_reg <= cfg_distance;
    layers_reg <= cfg_layers;
    commit_reg <= cfg_commit_layers;
    final_reg <= cfg_final;
    time_reg <= cfg_time_edges;
  end

  // Weights 1 to 7, free at reset and at every LOAD command and held in between
  reg basis_reg;
  reg [`KUF_CLASS_WEIGHTS_W-1:0] weights_reg;
  integer weight_class;

  wire load_command = cmd_valid && (cmd_code == `KUF_CMD_LOAD);

  always @(posedge clk) begin
    basis_reg <= cfg_basis;
    weights_reg <= cfg_weights;
  end

  always @* begin
    for (weight_class = 0; weight_class < `KUF_CLASSES; weight_class = weight_class + 1) begin
      assume (cfg_weights[weight_class*`KUF_WEIGHT_W+:`KUF_WEIGHT_W] != {`KUF_WEIGHT_W{1'b0}});
    end
    if (started && !load_command) begin
      assume (cfg_basis == basis_reg);
      assume (cfg_weights == weights_reg);
    end
  end

  always @* begin
    assume (cfg_distance[0] && cfg_distance >= `KUF_DIST_MIN && cfg_distance <= `KUF_DIST_MAX);
    assume (cfg_layers >= 1 && cfg_layers <= LAYERS);
    assume (cfg_commit_layers <= cfg_layers);
    if (started) begin
      assume (cfg_distance == distance_reg);
      assume (cfg_layers == layers_reg);
      assume (cfg_commit_layers == commit_reg);
      assume (cfg_final == final_reg);
      assume (cfg_time_edges == time_reg);
    end
  end

  // LOAD first with every layer in order, PEEL between a decode and the next
  // LOAD, commands only once the phase is over, load beats after LOAD and,
  // as contact jobs, after PEEL, reads only after PEEL, and never a load and
  // an access in one cycle
  reg loaded_reg = 1'b0;
  reg loading_reg = 1'b0;
  reg decoding_reg = 1'b0;
  reg peeled_reg = 1'b0;
  reg [`KUF_LAYER_W-1:0] load_count_reg = {`KUF_LAYER_W{1'b0}};

  wire loads_done = loading_reg && (load_count_reg == cfg_layers);
  wire cmd_allowed = loading_reg ? loads_done : (!loaded_reg || phase_over);
  wire known_cmd = cmd_code == `KUF_CMD_LOAD || cmd_code == `KUF_CMD_MERGE || cmd_code == `KUF_CMD_GROW ||
      cmd_code == `KUF_CMD_PEEL;
  wire acc_read = acc_op == `KUF_ACC_READ || acc_op == `KUF_ACC_READ_MARK;

  always @(posedge clk) begin
    if (!rst_n) begin
      loaded_reg <= 1'b0;
      loading_reg <= 1'b0;
      decoding_reg <= 1'b0;
      peeled_reg <= 1'b0;
      load_count_reg <= {`KUF_LAYER_W{1'b0}};
    end else if (cmd_valid) begin
      loading_reg <= (cmd_code == `KUF_CMD_LOAD);
      loaded_reg <= 1'b1;
      peeled_reg <= (cmd_code == `KUF_CMD_PEEL);
      load_count_reg <= {`KUF_LAYER_W{1'b0}};
      if (cmd_code == `KUF_CMD_MERGE || cmd_code == `KUF_CMD_GROW) begin
        decoding_reg <= 1'b1;
      end else if (cmd_code == `KUF_CMD_PEEL) begin
        decoding_reg <= 1'b0;
      end
    end else if (load_valid) begin
      load_count_reg <= load_count_reg + 1'b1;
    end
  end

  always @* begin
    if (!rst_n) begin
      assume (!cmd_valid && !load_valid && !acc_valid);
    end
    if (cmd_valid) begin
      assume (cmd_allowed);
      assume (known_cmd);
      assume (loaded_reg || cmd_code == `KUF_CMD_LOAD);
      assume (cmd_code != `KUF_CMD_LOAD || !decoding_reg);
      assume (!load_valid && !acc_valid);
    end
    if (load_valid) begin
      assume ((loading_reg && !loads_done && load_layer == load_count_reg) ||
          (peeled_reg && load_layer < cfg_layers));
      assume (!acc_valid);
    end
    if (acc_valid) begin
      assume (loaded_reg && !loading_reg);
      assume (peeled_reg || !acc_read);
      assume (acc_layer < cfg_layers);
      assume (acc_tile < TILES);
    end
  end

endmodule
