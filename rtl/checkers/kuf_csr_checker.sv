// Register block checker

`include "kuf_defs.vh"

module kuf_csr_checker (
    input logic clk,
    input logic rst_n,

    input logic [  `KUF_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                          s_axil_awvalid,
    input logic                          s_axil_awready,
    input logic [  `KUF_AXIL_DATA_W-1:0] s_axil_wdata,
    input logic [`KUF_AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input logic                          s_axil_wvalid,
    input logic                          s_axil_wready,
    input logic                          s_axil_bvalid,
    input logic                          s_axil_bready,
    input logic [  `KUF_AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                          s_axil_arvalid,
    input logic                          s_axil_arready,
    input logic [  `KUF_AXIL_DATA_W-1:0] s_axil_rdata,
    input logic                          s_axil_rvalid,
    input logic                          s_axil_rready,
    input logic                          irq,
    input logic                          epoch_open,
    input logic                          pend_valid,
    input logic                          pend_format,
    input logic                          epoch_free,
    input logic [      `KUF_EPOCH_W-1:0] epoch_next,
    input logic                          packet_start,
    input logic [       `KUF_EPOCHS-1:0] epoch_in_use,
    input logic [      `KUF_EPOCH_W-1:0] fmt_epoch,
    input logic                          fmt_leak,
    input logic                          pend_leak,
    input logic                          pend_erasure,
    input logic [      `KUF_EPOCH_W-1:0] epoch_sel,
    input logic                          epoch_leak,

    input logic                          write_now,
    input logic                          bvalid_reg,
    input logic [`KUF_AXIL_DATA_W/8-1:0] w_strb_reg,
    input logic [  `KUF_ST_STICKY_W-1:0] sticky_reg,
    input logic [  `KUF_ST_STICKY_W-1:0] irq_mask_reg,

    input logic                                    write_config,
    input logic                                    config_full,
    input logic                                    config_taken,
    input logic                                    written_same,
    input logic                                    written_format,
    input logic                                    entry_full,
    input logic [            `KUF_AXIL_DATA_W-1:0] written_set,
    input logic [            `KUF_AXIL_DATA_W-1:0] config_reg,
    input logic [            `KUF_AXIL_DATA_W-1:0] active_reg,
    input logic [            `KUF_AXIL_DATA_W-1:0] pending_reg,
    input logic [`KUF_EPOCHS*`KUF_AXIL_DATA_W-1:0] epoch_table_reg,

    input logic                                      write_weights,
    input logic                                      config_refused,
    input logic                                      weights_ok,
    input logic [              `KUF_AXIL_DATA_W-1:0] weights_reg,
    input logic [            `KUF_ALL_WEIGHTS_W-1:0] staged_weights,
    input logic [            `KUF_ALL_WEIGHTS_W-1:0] active_weights_reg,
    input logic [            `KUF_ALL_WEIGHTS_W-1:0] pending_weights_reg,
    input logic [`KUF_EPOCHS*`KUF_ALL_WEIGHTS_W-1:0] weight_table_reg,

    input logic                        leak_round,
    input logic                        clear_counters,
    input logic [`KUF_AXIL_DATA_W-1:0] leak_rounds_reg
);

  localparam DATA_W = `KUF_AXIL_DATA_W;
  localparam [DATA_W-1:0] FORMAT_FIELDS =
      ({{(DATA_W - 5) {1'b0}}, 5'h1f} << `KUF_CFG_DIST_LSB) |
      ({{(DATA_W - 1) {1'b0}}, 1'b1} << `KUF_CFG_ERASURE) |
      ({{(DATA_W - 1) {1'b0}}, 1'b1} << `KUF_CFG_LEAK) |
      ({{(DATA_W - 2) {1'b0}}, 2'h3} << `KUF_CFG_STREAMS_LSB);
  localparam WEIGHTS_W = `KUF_ALL_WEIGHTS_W;
  localparam FIELDS = 2 * `KUF_CLASSES;

  // Staged weights as a set holds them, and whether every field is 1 to 7
  logic [WEIGHTS_W-1:0] staged;
  logic staged_valid;
  always_comb begin
    staged_valid = 1'b1;
    for (int f = 0; f < FIELDS; f++) begin
      staged[f*`KUF_WEIGHT_W+:`KUF_WEIGHT_W] = weights_reg[f*`KUF_WEIGHTS_FIELD_W+:`KUF_WEIGHT_W];
      if (weights_reg[f*`KUF_WEIGHTS_FIELD_W+:`KUF_WEIGHTS_FIELD_W] == '0 ||
          weights_reg[f*`KUF_WEIGHTS_FIELD_W+:`KUF_WEIGHTS_FIELD_W] > 4'd7) begin
        staged_valid = 1'b0;
      end
    end
  end

  // Correlation only with basis both, in CONFIG, the pending set and every entry
  function automatic logic corr_allowed(logic [DATA_W-1:0] set);
    return !set[`KUF_CFG_CORR] || set[`KUF_CFG_BASIS_MSB:`KUF_CFG_BASIS_LSB] == `KUF_BASIS_BOTH;
  endfunction

  logic table_corr_allowed;
  always_comb begin
    table_corr_allowed = 1'b1;
    for (int e = 0; e < `KUF_EPOCHS; e++) begin
      if (!corr_allowed(epoch_table_reg[e*DATA_W+:DATA_W])) table_corr_allowed = 1'b0;
    end
  end

  // Every weight in the table, of open and unopened entries alike, is 1 to 7
  logic table_weights_valid;
  always_comb begin
    table_weights_valid = 1'b1;
    for (int w = 0; w < `KUF_EPOCHS * FIELDS; w++) begin
      if (weight_table_reg[w*`KUF_WEIGHT_W+:`KUF_WEIGHT_W] == '0) table_weights_valid = 1'b0;
    end
  end

  // Requests hold until taken (the master's duty)
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // Responses hold until taken
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid);

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));

  // One write in flight, and each write answered once
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_now |-> !bvalid_reg);

  a_response_follows :
  assert property (@(posedge clk) disable iff (!rst_n) write_now |=> s_axil_bvalid);

  // Unstrobed bytes are never written or cleared
  a_strobe_mask :
  assert property (@(posedge clk) disable iff (!rst_n) write_now && !w_strb_reg[0] |=> $stable(
      irq_mask_reg
  ));

  a_strobe_clear :
  assert property (@(posedge clk) disable iff (!rst_n) write_now && !w_strb_reg[0] |=> ($past(
      sticky_reg
  ) & ~sticky_reg) == '0);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready);

  // Epochs open only with a pending set, into an entry no round carries
  a_open_pending :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_open |-> pend_valid && epoch_free);

  a_open_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_open |-> !epoch_in_use[epoch_next]);

  a_next_free :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_free |-> !epoch_in_use[epoch_next]);

  a_free_any :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_free == (epoch_in_use != '1));

  a_open_moves :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_open |=> fmt_epoch == $past(
      epoch_next
  ));

  a_epoch_steps :
  assert property (@(posedge clk) disable iff (!rst_n) !epoch_open |=> $stable(fmt_epoch));

  a_table_steady :
  assert property (@(posedge clk) disable iff (!rst_n) !epoch_open |=> $stable(
      epoch_table_reg
  ) && $stable(
      active_reg
  ) && $stable(
      weight_table_reg
  ) && $stable(
      active_weights_reg
  ));

  a_open_takes_pending :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_open |=> active_reg == $past(
      pending_reg
  ) && active_weights_reg == $past(
      pending_weights_reg
  ));

  a_active_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_reg == epoch_table_reg[fmt_epoch*DATA_W+:DATA_W] &&
      active_weights_reg == weight_table_reg[fmt_epoch*WEIGHTS_W+:WEIGHTS_W]);

  // A pending set always differs from the newest epoch, weights included,
  // and pend_format tells whether it differs in a format field
  a_pending_differs :
  assert property (@(posedge clk) disable iff (!rst_n)
      pend_valid |-> {pending_reg, pending_weights_reg} != {active_reg, active_weights_reg});

  a_pending_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      pend_valid |-> pend_format == ((pending_reg & FORMAT_FIELDS) != (active_reg & FORMAT_FIELDS)));

  // Refusal for a full table: only a set without a format change that needs
  // an entry while all four are in use, counting the entry taken by a first
  // beat in the same cycle, and it changes nothing the write would touch
  logic [`KUF_EPOCHS-1:0] carried;
  always_comb begin
    carried = '0;
    if (epoch_open) carried[epoch_next] = 1'b1;
    else if (packet_start) carried[fmt_epoch] = 1'b1;
  end

  a_open_starts :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_open |-> packet_start);

  a_full_in_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      config_full |-> write_config && !written_same && !written_format && entry_full);

  a_full_every_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      config_full |-> (epoch_in_use | carried) == '1);

  a_free_entry_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      (epoch_in_use | carried) != '1 |-> !config_full);

  a_full_no_change :
  assert property (@(posedge clk) disable iff (!rst_n) config_full |=> $stable(
      config_reg
  ) && $stable(
      pending_reg
  ) && pend_valid == $past(
      pend_valid && !epoch_open
  ) && (!pend_valid || $stable(
      pend_format
  )));

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      config_full |=> sticky_reg[`KUF_ST_EPOCH_FULL]);

  a_format_never_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_config && written_format |-> !config_full);

  // A set equal to the newest epoch cancels, any other accepted set pends
  a_equal_cancels :
  assert property (@(posedge clk) disable iff (!rst_n)
      config_taken && written_same |=> !pend_valid && config_reg == active_reg);

  a_differs_pends :
  assert property (@(posedge clk) disable iff (!rst_n)
      config_taken && !written_same |=> pend_valid && pending_reg == config_reg);

  a_pending_moves :
  assert property (@(posedge clk) disable iff (!rst_n) !config_taken |=> $stable(
      pending_reg
  ) && $stable(
      pending_weights_reg
  ));

  // Weights: WEIGHTS only stages, a CONFIG write takes the staged weights
  // whole, and a field of 0 or 8 and above refuses it
  a_weights_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
      weights_ok == staged_valid && staged_weights == staged);

  a_staging_steady :
  assert property (@(posedge clk) disable iff (!rst_n) !write_weights |=> $stable(weights_reg));

  a_staging_only :
  assert property (@(posedge clk) disable iff (!rst_n) write_weights |=> $stable(
      config_reg
  ) && $stable(
      pending_reg
  ) && $stable(
      pending_weights_reg
  ) && pend_valid == $past(
      pend_valid && !epoch_open
  ));

  a_weights_refuse :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_config && !staged_valid |-> config_refused && !config_taken && !config_full);

  a_refused_no_change :
  assert property (@(posedge clk) disable iff (!rst_n) config_refused |=> $stable(
      config_reg
  ) && $stable(
      pending_reg
  ) && $stable(
      pending_weights_reg
  ) && sticky_reg[`KUF_ST_BAD_CONFIG]);

  a_pends_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
      config_taken && !written_same |=> pending_weights_reg == $past(
      staged
  ));

  a_equal_weights :
  assert property (@(posedge clk) disable iff (!rst_n)
      config_taken && written_same |-> staged == (epoch_open ? pending_weights_reg :
                                                                active_weights_reg));

  a_table_weights :
  assert property (@(posedge clk) disable iff (!rst_n) table_weights_valid);

  a_corr_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_config && !corr_allowed(written_set) |-> config_refused && !config_taken && !config_full);

  a_corr_sets :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_allowed(config_reg) && corr_allowed(pending_reg) && table_corr_allowed);

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(sticky_reg & irq_mask_reg));

  // LEAK outputs read the newest epoch, the pending set and the selected entry
  a_leak_outputs :
  assert property (@(posedge clk) disable iff (!rst_n)
      fmt_leak == active_reg[`KUF_CFG_LEAK] && pend_leak == pending_reg[`KUF_CFG_LEAK] &&
      epoch_leak == epoch_table_reg[epoch_sel*DATA_W+`KUF_CFG_LEAK]);

  // LEAK changes at ingest only with a format switch
  a_leak_switch :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(epoch_open && pend_format) |=> $stable(fmt_leak));

  a_leak_pends_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      pend_valid && pend_leak != fmt_leak |-> pend_format);

  // LEAK_ROUNDS steps by the pulse, and a clear of the same cycle wins
  a_leak_rounds_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear_counters |=> leak_rounds_reg == $past(leak_rounds_reg) + DATA_W'($past(leak_round)));

  a_leak_rounds_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear_counters |=> leak_rounds_reg == '0);

  a_leak_rounds_reset :
  assert property (@(posedge clk) !rst_n |=> leak_rounds_reg == '0);

  a_leak_rounds_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && s_axil_arready && s_axil_araddr == `KUF_REG_LEAK_ROUNDS |=>
      s_axil_rdata == $past(leak_rounds_reg));

  c_leak_on :
  cover property (@(posedge clk) disable iff (!rst_n) epoch_open && pend_leak && !fmt_leak);

  c_leak_off :
  cover property (@(posedge clk) disable iff (!rst_n) epoch_open && !pend_leak && fmt_leak);

  c_leak_erasure :
  cover property (@(posedge clk) disable iff (!rst_n) epoch_open && pend_leak && pend_erasure);

  c_leak_held_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      pend_valid && pend_leak != fmt_leak && epoch_in_use == '1);

  c_leak_clear_pulse :
  cover property (@(posedge clk) disable iff (!rst_n) clear_counters && leak_round);

  c_leak_rounds_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      leak_round && !clear_counters && leak_rounds_reg == '1);

  // Nothing ready, valid or raised in reset
  always_comb begin
    if (!rst_n) begin
      a_reset_quiet :
      assert (!s_axil_awready && !s_axil_wready && !s_axil_arready &&
                              !s_axil_bvalid && !s_axil_rvalid && !irq);
    end
  end

endmodule

bind kuf_csr kuf_csr_checker u_csr_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axil_awaddr      (s_axil_awaddr),
    .s_axil_awvalid     (s_axil_awvalid),
    .s_axil_awready     (s_axil_awready),
    .s_axil_wdata       (s_axil_wdata),
    .s_axil_wstrb       (s_axil_wstrb),
    .s_axil_wvalid      (s_axil_wvalid),
    .s_axil_wready      (s_axil_wready),
    .s_axil_bvalid      (s_axil_bvalid),
    .s_axil_bready      (s_axil_bready),
    .s_axil_araddr      (s_axil_araddr),
    .s_axil_arvalid     (s_axil_arvalid),
    .s_axil_arready     (s_axil_arready),
    .s_axil_rdata       (s_axil_rdata),
    .s_axil_rvalid      (s_axil_rvalid),
    .s_axil_rready      (s_axil_rready),
    .irq                (irq),
    .epoch_open         (epoch_open),
    .pend_valid         (pend_valid),
    .pend_format        (pend_format),
    .epoch_free         (epoch_free),
    .epoch_next         (epoch_next),
    .packet_start       (packet_start),
    .epoch_in_use       (epoch_in_use),
    .fmt_epoch          (fmt_epoch),
    .fmt_leak           (fmt_leak),
    .pend_leak          (pend_leak),
    .pend_erasure       (pend_erasure),
    .epoch_sel          (epoch_sel),
    .epoch_leak         (epoch_leak),
    .write_now          (write_now),
    .bvalid_reg         (bvalid_reg),
    .w_strb_reg         (w_strb_reg),
    .sticky_reg         (sticky_reg),
    .irq_mask_reg       (irq_mask_reg),
    .write_config       (write_config),
    .config_full        (config_full),
    .config_taken       (config_taken),
    .written_same       (written_same),
    .written_format     (written_format),
    .entry_full         (entry_full),
    .written_set        (written_set),
    .config_reg         (config_reg),
    .active_reg         (active_reg),
    .pending_reg        (pending_reg),
    .epoch_table_reg    (epoch_table_reg),
    .write_weights      (write_weights),
    .config_refused     (config_refused),
    .weights_ok         (weights_ok),
    .weights_reg        (weights_reg),
    .staged_weights     (staged_weights),
    .active_weights_reg (active_weights_reg),
    .pending_weights_reg(pending_weights_reg),
    .weight_table_reg   (weight_table_reg),
    .leak_round         (leak_round),
    .clear_counters     (clear_counters),
    .leak_rounds_reg    (leak_rounds_reg)
);
