// Tile with free inputs and reset in the first cycle, for the mutant proofs
//
// Every input is free, so a property proved here holds whatever the array
// and the window manager do.

`include "kuf_defs.vh"

module kuf_tile_scan_formal (
    input wire                             clk,
    input wire [          `KUF_TILE_W-1:0] id_base,
    input wire                             row_code,
    input wire                             row_north,
    input wire                             row_south,
    input wire                             column_code,
    input wire                             column_west,
    input wire                             column_east,
    input wire [         `KUF_LAYER_W-1:0] cfg_layers,
    input wire [         `KUF_LAYER_W-1:0] cfg_commit_layers,
    input wire                             cfg_final,
    input wire                             cfg_time_edges,
    input wire                             cmd_valid,
    input wire [           `KUF_CMD_W-1:0] cmd_code,
    input wire                             load_valid,
    input wire [         `KUF_LAYER_W-1:0] load_layer,
    input wire                             load_defect,
    input wire [           `KUF_LINKS-1:0] load_erasure,
    input wire                             acc_valid,
    input wire [        `KUF_ACC_OP_W-1:0] acc_op,
    input wire [         `KUF_LAYER_W-1:0] acc_layer,
    input wire                             acc_row_north,
    input wire                             acc_row_own,
    input wire                             acc_row_south,
    input wire                             acc_slot_west,
    input wire                             acc_slot_own,
    input wire                             acc_slot_east,
    input wire                             min_mode,
    input wire [           `KUF_LINKS-1:0] lo_ack,
    input wire [           `KUF_LINKS-1:0] li_req,
    input wire [`KUF_LINKS*`KUF_MSG_W-1:0] li_data,
    input wire                             tok_ready
);

  kuf_formal_clock u_clock (
      .clk(clk)
  );

  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  wire rst_n = started;

  kuf_tile dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .id_base           (id_base),
      .row_code          (row_code),
      .row_north         (row_north),
      .row_south         (row_south),
      .column_code       (column_code),
      .column_west       (column_west),
      .column_east       (column_east),
      .cfg_layers        (cfg_layers),
      .cfg_commit_layers (cfg_commit_layers),
      .cfg_final         (cfg_final),
      .cfg_time_edges    (cfg_time_edges),
      .cmd_valid         (cmd_valid),
      .cmd_code          (cmd_code),
      .load_valid        (load_valid),
      .load_layer        (load_layer),
      .load_defect       (load_defect),
      .load_erasure      (load_erasure),
      .acc_valid         (acc_valid),
      .acc_op            (acc_op),
      .acc_layer         (acc_layer),
      .acc_row_north     (acc_row_north),
      .acc_row_own       (acc_row_own),
      .acc_row_south     (acc_row_south),
      .acc_slot_west     (acc_slot_west),
      .acc_slot_own      (acc_slot_own),
      .acc_slot_east     (acc_slot_east),
      .min_mode          (min_mode),
      .lo_req            (),
      .lo_data           (),
      .lo_ack            (lo_ack),
      .li_req            (li_req),
      .li_data           (li_data),
      .li_ack            (),
      .resp_valid        (),
      .resp_word         (),
      .resp_far_half     (),
      .resp_far_visited  (),
      .resp_role_edge    (),
      .resp_role_boundary(),
      .min_valid         (),
      .min_layer         (),
      .tok_valid         (),
      .tok_root          (),
      .tok_ready         (tok_ready),
      .cpl_active        (),
      .cpl_odd           ()
  );

  // A scan in stage 1 always carries a growth phase (MERGE, ODD or GROW),
  // so the IDLE arm of the scan update is never taken by a valid job. The
  // reach task must fail: it shows that a MERGE scan does reach stage 1.
`ifdef KUF_PROOF_REACH
  localparam [1:0] SCAN_PHASE = 2'd1;
`else
  localparam [1:0] SCAN_PHASE = 2'd0;
`endif

  always @(posedge clk) begin
    if (rst_n) begin
      a_scan_phase : assert (!(dut.r1_valid_reg && dut.r1_source_reg == 2'd3 &&
          dut.r1_kind_reg == SCAN_PHASE));
    end
  end

endmodule
