// Register block
//
// AXI4-Lite slave with the configuration epochs, sticky flags, counters and
// read-back ports. A CONFIG write forms a set from its fields and the weights
// staged in WEIGHTS. A valid set that differs from the newest epoch waits as
// the pending set until ingest pulses epoch_open, which opens it in a free one
// of four entries. Writes take effect the cycle after both address and data
// are held, and reads sample the registers in the cycle their address is
// accepted.

`include "kuf_defs.vh"

module kuf_csr #(
    parameter MAX_DISTANCE = `KUF_MAX_DISTANCE,
    parameter MAX_WINDOW   = `KUF_MAX_WINDOW
) (
    input wire clk,
    input wire rst_n,

    input  wire [  `KUF_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                          s_axil_awvalid,
    output wire                          s_axil_awready,
    input  wire [  `KUF_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [`KUF_AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  wire                          s_axil_wvalid,
    output wire                          s_axil_wready,
    output wire [                   1:0] s_axil_bresp,
    output wire                          s_axil_bvalid,
    input  wire                          s_axil_bready,
    input  wire [  `KUF_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire                          s_axil_arvalid,
    output wire                          s_axil_arready,
    output wire [  `KUF_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                   1:0] s_axil_rresp,
    output wire                          s_axil_rvalid,
    input  wire                          s_axil_rready,
    output wire                          irq,

    // Format at ingest
    output wire [  `KUF_DIST_W-1:0] fmt_distance,
    output wire                     fmt_erasure,
    output wire                     fmt_leak,
    output wire [`KUF_STREAM_W-1:0] fmt_streams,
    output wire [ `KUF_EPOCH_W-1:0] fmt_epoch,
    output wire                     pend_valid,
    output wire                     pend_format,
    output wire [  `KUF_DIST_W-1:0] pend_distance,
    output wire                     pend_erasure,
    output wire                     pend_leak,
    output wire [`KUF_STREAM_W-1:0] pend_streams,
    output wire                     epoch_free,
    output wire [ `KUF_EPOCH_W-1:0] epoch_next,
    input  wire                     epoch_open,
    input  wire                     packet_start,

    // Epoch table
    input  wire [      `KUF_EPOCH_W-1:0] epoch_sel,
    output wire [       `KUF_DIST_W-1:0] epoch_distance,
    output wire [      `KUF_LAYER_W-1:0] epoch_window,
    output wire [      `KUF_BASIS_W-1:0] epoch_basis,
    output wire                          epoch_codecap,
    output wire                          epoch_erasure,
    output wire                          epoch_leak,
    output wire                          epoch_logical,
    output wire                          epoch_corr,
    output wire [`KUF_ALL_WEIGHTS_W-1:0] epoch_weights,
    input  wire [       `KUF_EPOCHS-1:0] epoch_in_use,
    output wire [      `KUF_LAYER_W-1:0] newest_window,

    // Round timer and stagger
    output wire [         `KUF_AXIL_DATA_W-1:0] round_period,
    input  wire [`KUF_STREAMS*`KUF_LAYER_W-1:0] stagger_k,

    // Events and statistics
    input wire                        busy,
    input wire                        drop_overflow,
    input wire                        drop_framing,
    input wire                        stat_window,
    input wire [`KUF_AXIL_DATA_W-1:0] stat_decode_cycles,
    input wire                        stat_grow_step,
    input wire                        stat_cluster,
    input wire                        leak_round,

    // Frames and observables
    input  wire [                     2*`KUF_STREAMS-1:0] observables,
    output wire [                      `KUF_STREAM_W-1:0] frame_rd_stream,
    output wire                                           frame_rd_pauli,
    output wire [`KUF_FSEL_WORD_MSB-`KUF_FSEL_WORD_LSB:0] frame_rd_word,
    input  wire [                   `KUF_AXIL_DATA_W-1:0] frame_rd_data
);

  localparam DATA_W = `KUF_AXIL_DATA_W;
  localparam STICKY_W = `KUF_ST_STICKY_W;
  localparam PERIOD_W = 16;
  localparam [PERIOD_W-1:0] PERIOD_RESET = `KUF_PERIOD_RESET;
  localparam RESP_OKAY = 2'b00;
  localparam WIN_W = `KUF_CFG_WIN_MSB - `KUF_CFG_WIN_LSB + 1;
  localparam SEL_WORD_W = `KUF_FSEL_WORD_MSB - `KUF_FSEL_WORD_LSB + 1;
  localparam WEIGHT_W = `KUF_WEIGHT_W;
  localparam FIELDS = 2 * `KUF_CLASSES;
  localparam FIELD_W = `KUF_WEIGHTS_FIELD_W;
  localparam SET_WEIGHTS_W = `KUF_ALL_WEIGHTS_W;
  localparam [SET_WEIGHTS_W-1:0] WEIGHTS_UNIT = {FIELDS{`KUF_WEIGHT_UNIT}};

  // CONFIG layout
  localparam [DATA_W-1:0] CFG_FIELDS =
      ({{(DATA_W - 5) {1'b0}}, 5'h1f} << `KUF_CFG_DIST_LSB) |
      ({{(DATA_W - 6) {1'b0}}, 6'h3f} << `KUF_CFG_WIN_LSB) |
      ({{(DATA_W - 2) {1'b0}}, 2'h3} << `KUF_CFG_BASIS_LSB) |
      ({{(DATA_W - 1) {1'b0}}, 1'b1} << `KUF_CFG_CODECAP) |
      ({{(DATA_W - 1) {1'b0}}, 1'b1} << `KUF_CFG_ERASURE) |
      ({{(DATA_W - 1) {1'b0}}, 1'b1} << `KUF_CFG_CORR) |
      ({{(DATA_W - 1) {1'b0}}, 1'b1} << `KUF_CFG_LEAK) |
      ({{(DATA_W - 2) {1'b0}}, 2'h3} << `KUF_CFG_STREAMS_LSB) |
      ({{(DATA_W - 1) {1'b0}}, 1'b1} << `KUF_CFG_LOGICAL);
  localparam [DATA_W-1:0] CFG_RESET =
      ({{(DATA_W - 5) {1'b0}}, MAX_DISTANCE[4:0]} << `KUF_CFG_DIST_LSB) |
      ({{(DATA_W - 6) {1'b0}}, MAX_WINDOW[5:0]} << `KUF_CFG_WIN_LSB) |
      ({{(DATA_W - 2) {1'b0}}, `KUF_BASIS_BOTH} << `KUF_CFG_BASIS_LSB);

  // Writable registers, decoded from the address as it is accepted so that
  // the write selects come straight from registers
  localparam WR_CTRL = 0;
  localparam WR_STATUS = 1;
  localparam WR_IRQ_MASK = 2;
  localparam WR_CONFIG = 3;
  localparam WR_PERIOD = 4;
  localparam WR_FRAME_SEL = 5;
  localparam WR_WEIGHTS = 6;
  localparam WRITABLE = 7;

  // Write channel
  reg                 aw_full_reg;
  reg  [WRITABLE-1:0] aw_sel_reg;
  wire [WRITABLE-1:0] aw_sel;
  reg                 w_full_reg;
  reg  [  DATA_W-1:0] w_data_reg;
  reg  [DATA_W/8-1:0] w_strb_reg;
  reg                 bvalid_reg;
  wire                write_now;

  assign s_axil_awready = rst_n && !aw_full_reg;
  assign s_axil_wready = rst_n && !w_full_reg;
  assign write_now = aw_full_reg && w_full_reg && !bvalid_reg;
  assign s_axil_bvalid = rst_n && bvalid_reg;
  assign s_axil_bresp = RESP_OKAY;

  assign aw_sel[WR_CTRL] = (s_axil_awaddr == `KUF_REG_CTRL);
  assign aw_sel[WR_STATUS] = (s_axil_awaddr == `KUF_REG_STATUS);
  assign aw_sel[WR_IRQ_MASK] = (s_axil_awaddr == `KUF_REG_IRQ_MASK);
  assign aw_sel[WR_CONFIG] = (s_axil_awaddr == `KUF_REG_CONFIG);
  assign aw_sel[WR_PERIOD] = (s_axil_awaddr == `KUF_REG_ROUND_PERIOD);
  assign aw_sel[WR_FRAME_SEL] = (s_axil_awaddr == `KUF_REG_FRAME_SEL);
  assign aw_sel[WR_WEIGHTS] = (s_axil_awaddr == `KUF_REG_WEIGHTS);

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_full_reg <= 1'b0;
      aw_sel_reg  <= {WRITABLE{1'b0}};
      w_full_reg  <= 1'b0;
      w_data_reg  <= {DATA_W{1'b0}};
      w_strb_reg  <= {(DATA_W / 8) {1'b0}};
      bvalid_reg  <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full_reg <= 1'b1;
        aw_sel_reg  <= aw_sel;
      end else if (write_now) begin
        aw_full_reg <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_full_reg <= 1'b1;
        w_data_reg <= s_axil_wdata;
        w_strb_reg <= s_axil_wstrb;
      end else if (write_now) begin
        w_full_reg <= 1'b0;
      end
      if (write_now) begin
        bvalid_reg <= 1'b1;
      end else if (s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  // Byte strobes as a bit mask. A write keeps the unstrobed bytes of the
  // register's read value, and a write-one-to-clear hits strobed bytes only.
  wire [DATA_W-1:0] strobe_bits;

  genvar strobe;
  generate
    for (strobe = 0; strobe < DATA_W / 8; strobe = strobe + 1) begin : g_strobe
      assign strobe_bits[strobe*8+:8] = {8{w_strb_reg[strobe]}};
    end
  endgenerate
  wire [DATA_W-1:0] write_bits = w_data_reg & strobe_bits;

  // Register write selects
  wire write_ctrl;
  wire write_status;
  wire write_irq_mask;
  wire write_config;
  wire write_period;
  wire write_frame_sel;
  wire write_weights;
  wire clear_counters;

  assign write_ctrl = write_now && aw_sel_reg[WR_CTRL];
  assign write_status = write_now && aw_sel_reg[WR_STATUS];
  assign write_irq_mask = write_now && aw_sel_reg[WR_IRQ_MASK];
  assign write_config = write_now && aw_sel_reg[WR_CONFIG];
  assign write_period = write_now && aw_sel_reg[WR_PERIOD];
  assign write_frame_sel = write_now && aw_sel_reg[WR_FRAME_SEL];
  assign write_weights = write_now && aw_sel_reg[WR_WEIGHTS];
  assign clear_counters = write_ctrl && w_data_reg[`KUF_CTRL_CLR_COUNTERS] &&
      strobe_bits[`KUF_CTRL_CLR_COUNTERS];

  // Weight staging. A set takes the low three bits of each field, and a
  // field of 0 or 8 and above refuses the CONFIG write that would take it.
  reg [DATA_W-1:0] weights_reg;
  reg [SET_WEIGHTS_W-1:0] staged_weights;
  reg weights_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      weights_reg <= `KUF_WEIGHTS_RESET;
    end else if (write_weights) begin
      weights_reg <= (weights_reg & ~strobe_bits) | write_bits;
    end
  end

  integer field;
  always @(*) begin
    weights_ok = 1'b1;
    for (field = 0; field < FIELDS; field = field + 1) begin
      staged_weights[field*WEIGHT_W+:WEIGHT_W] = weights_reg[field*FIELD_W+:WEIGHT_W];
      if (weights_reg[field*FIELD_W+WEIGHT_W] ||
          (weights_reg[field*FIELD_W+:WEIGHT_W] == {WEIGHT_W{1'b0}})) begin
        weights_ok = 1'b0;
      end
    end
  end

  // Configuration and epochs
  reg  [                   DATA_W-1:0] config_reg;
  reg  [                   DATA_W-1:0] active_reg;
  reg  [                   DATA_W-1:0] pending_reg;
  reg                                  pend_valid_reg;
  reg                                  pend_format_reg;
  reg  [             `KUF_EPOCH_W-1:0] epoch_reg;
  reg  [       `KUF_EPOCHS*DATA_W-1:0] epoch_table_reg;
  reg  [            SET_WEIGHTS_W-1:0] active_weights_reg;
  reg  [            SET_WEIGHTS_W-1:0] pending_weights_reg;
  reg  [`KUF_EPOCHS*SET_WEIGHTS_W-1:0] weight_table_reg;
  wire [              `KUF_EPOCHS-1:0] ring_free;
  reg  [             `KUF_EPOCH_W-1:0] ring_offset;
  wire [              `KUF_EPOCHS-1:0] newest_bit;
  wire [              `KUF_EPOCHS-1:0] free_entries;
  wire [                   DATA_W-1:0] written_set;
  wire [              `KUF_DIST_W-1:0] written_distance;
  wire [                    WIN_W-1:0] written_window;
  wire [             `KUF_BASIS_W-1:0] written_basis;
  wire [            `KUF_STREAM_W-1:0] written_streams;
  wire                                 same_as_active;
  wire                                 same_as_pending;
  wire                                 format_vs_active;
  wire                                 format_vs_pending;
  wire                                 written_same;
  wire                                 written_format;
  wire                                 full_idle;
  wire                                 full_carry;
  wire                                 full_open;
  wire                                 entry_full;
  wire                                 config_ok;
  wire                                 config_refused;
  wire                                 config_full;
  wire                                 config_taken;
  wire                                 config_pends;

  // Entry of the next epoch: the first free one in ring order after the
  // newest, the newest itself last
  genvar ring;
  generate
    for (ring = 0; ring < `KUF_EPOCHS; ring = ring + 1) begin : g_ring
      localparam [`KUF_EPOCH_W-1:0] STEP = ring + 1;
      wire [`KUF_EPOCH_W-1:0] entry = epoch_reg + STEP;
      assign ring_free[ring] = !epoch_in_use[entry];
    end
  endgenerate

  integer step;
  always @(*) begin
    ring_offset = {`KUF_EPOCH_W{1'b1}};
    for (step = `KUF_EPOCHS - 1; step >= 0; step = step - 1) begin
      if (ring_free[step]) begin
        ring_offset = step[`KUF_EPOCH_W-1:0];
      end
    end
  end

  assign epoch_next = epoch_reg + ring_offset + {{(`KUF_EPOCH_W - 1) {1'b0}}, 1'b1};
  assign newest_bit = {{(`KUF_EPOCHS - 1) {1'b0}}, 1'b1} << epoch_reg;

  assign written_set = ((config_reg & ~strobe_bits) | write_bits) & CFG_FIELDS;
  assign written_distance = written_set[`KUF_CFG_DIST_MSB:`KUF_CFG_DIST_LSB];
  assign written_window = written_set[`KUF_CFG_WIN_MSB:`KUF_CFG_WIN_LSB];
  assign written_basis = written_set[`KUF_CFG_BASIS_MSB:`KUF_CFG_BASIS_LSB];
  assign written_streams = written_set[`KUF_CFG_STREAMS_MSB:`KUF_CFG_STREAMS_LSB];

  // Refusal rules, with the largest distance and window of the build
  assign config_ok = written_distance[0] &&
      (written_distance >= `KUF_DIST_MIN) && (written_distance <= MAX_DISTANCE[`KUF_DIST_W-1:0]) &&
      !written_window[0] && (written_window >= `KUF_WIN_MIN) && (written_window <= MAX_WINDOW[WIN_W-1:0]) &&
      (written_basis != 2'd3) &&
      !(written_set[`KUF_CFG_CORR] && (written_basis != `KUF_BASIS_BOTH)) &&
      !((written_streams != {`KUF_STREAM_W{1'b0}}) && (written_distance > `KUF_SMALL_DIST_MAX)) &&
      weights_ok;

  // A write is checked against the epoch that an opening in its own cycle
  // makes newest. We compare with both candidates from registers and let the
  // late epoch_open pick a result, which keeps it off the 32-bit compare. The
  // staged weights are compared register to register beside it.
  assign same_as_active = (written_set == active_reg) && (staged_weights == active_weights_reg);
  assign same_as_pending = (written_set == pending_reg) && (staged_weights == pending_weights_reg);
  assign format_vs_active =
      (written_distance != active_reg[`KUF_CFG_DIST_MSB:`KUF_CFG_DIST_LSB]) ||
      (written_set[`KUF_CFG_ERASURE] != active_reg[`KUF_CFG_ERASURE]) ||
      (written_set[`KUF_CFG_LEAK] != active_reg[`KUF_CFG_LEAK]) ||
      (written_streams != active_reg[`KUF_CFG_STREAMS_MSB:`KUF_CFG_STREAMS_LSB]);
  assign format_vs_pending =
      (written_distance != pending_reg[`KUF_CFG_DIST_MSB:`KUF_CFG_DIST_LSB]) ||
      (written_set[`KUF_CFG_ERASURE] != pending_reg[`KUF_CFG_ERASURE]) ||
      (written_set[`KUF_CFG_LEAK] != pending_reg[`KUF_CFG_LEAK]) ||
      (written_streams != pending_reg[`KUF_CFG_STREAMS_MSB:`KUF_CFG_STREAMS_LSB]);
  assign written_same = epoch_open ? same_as_pending : same_as_active;
  assign written_format = epoch_open ? format_vs_pending : format_vs_active;

  // A set without a format change needs an entry at once, so it is refused
  // when all four are in use. A packet whose first beat is taken in the cycle
  // of the write comes before it at the ports, so we count the entry it takes
  // (the newest, or the one it opens) as in use. epoch_open and packet_start
  // arrive late from s_axis and only pick among the three results. An opening
  // takes a free entry, so after it the table is full when at most one was
  // free. We test that rather than decode epoch_next, which keeps the ring
  // search off the path to the pending set.
  assign full_idle = &epoch_in_use;
  assign full_carry = &(epoch_in_use | newest_bit);
  assign free_entries = ~epoch_in_use;
  assign full_open = (free_entries & (free_entries - 1'b1)) == {`KUF_EPOCHS{1'b0}};
  assign entry_full = epoch_open ? full_open : packet_start ? full_carry : full_idle;

  assign config_refused = write_config && !config_ok;
  assign config_full = write_config && config_ok && !written_same && !written_format && entry_full;
  assign config_taken = write_config && config_ok && !config_full;
  assign config_pends = config_taken && !written_same;

  genvar epoch;
  generate
    for (epoch = 0; epoch < `KUF_EPOCHS; epoch = epoch + 1) begin : g_epoch
      localparam [`KUF_EPOCH_W-1:0] ID = epoch;
      always @(posedge clk) begin
        if (!rst_n) begin
          epoch_table_reg[epoch*DATA_W+:DATA_W] <= CFG_RESET;
          weight_table_reg[epoch*SET_WEIGHTS_W+:SET_WEIGHTS_W] <= WEIGHTS_UNIT;
        end else if (epoch_open && (epoch_next == ID)) begin
          epoch_table_reg[epoch*DATA_W+:DATA_W] <= pending_reg;
          weight_table_reg[epoch*SET_WEIGHTS_W+:SET_WEIGHTS_W] <= pending_weights_reg;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      config_reg <= CFG_RESET;
      active_reg <= CFG_RESET;
      pending_reg <= CFG_RESET;
      active_weights_reg <= WEIGHTS_UNIT;
      pending_weights_reg <= WEIGHTS_UNIT;
      pend_valid_reg <= 1'b0;
      pend_format_reg <= 1'b0;
      epoch_reg <= {`KUF_EPOCH_W{1'b0}};
    end else begin
      if (epoch_open) begin
        active_reg <= pending_reg;
        active_weights_reg <= pending_weights_reg;
        epoch_reg <= epoch_next;
      end
      if (config_taken) begin
        config_reg <= written_set;
      end
      if (config_pends) begin
        pending_reg <= written_set;
        pending_weights_reg <= staged_weights;
        pend_valid_reg <= 1'b1;
        pend_format_reg <= written_format;
      end else if (config_taken || epoch_open) begin
        pend_valid_reg <= 1'b0;
      end
    end
  end

  assign fmt_distance = active_reg[`KUF_CFG_DIST_MSB:`KUF_CFG_DIST_LSB];
  assign fmt_erasure = active_reg[`KUF_CFG_ERASURE];
  assign fmt_leak = active_reg[`KUF_CFG_LEAK];
  assign fmt_streams = active_reg[`KUF_CFG_STREAMS_MSB:`KUF_CFG_STREAMS_LSB];
  assign fmt_epoch = epoch_reg;
  assign newest_window = active_reg[`KUF_CFG_WIN_MSB:`KUF_CFG_WIN_LSB];
  assign pend_valid = pend_valid_reg;
  assign pend_format = pend_format_reg;
  assign pend_distance = pending_reg[`KUF_CFG_DIST_MSB:`KUF_CFG_DIST_LSB];
  assign pend_erasure = pending_reg[`KUF_CFG_ERASURE];
  assign pend_leak = pending_reg[`KUF_CFG_LEAK];
  assign pend_streams = pending_reg[`KUF_CFG_STREAMS_MSB:`KUF_CFG_STREAMS_LSB];
  assign epoch_free = !(&epoch_in_use);

  assign epoch_distance = epoch_table_reg[epoch_sel*DATA_W+`KUF_CFG_DIST_LSB+:`KUF_DIST_W];
  assign epoch_window = epoch_table_reg[epoch_sel*DATA_W+`KUF_CFG_WIN_LSB+:`KUF_LAYER_W];
  assign epoch_basis = epoch_table_reg[epoch_sel*DATA_W+`KUF_CFG_BASIS_LSB+:`KUF_BASIS_W];
  assign epoch_codecap = epoch_table_reg[epoch_sel*DATA_W+`KUF_CFG_CODECAP];
  assign epoch_erasure = epoch_table_reg[epoch_sel*DATA_W+`KUF_CFG_ERASURE];
  assign epoch_leak = epoch_table_reg[epoch_sel*DATA_W+`KUF_CFG_LEAK];
  assign epoch_logical = epoch_table_reg[epoch_sel*DATA_W+`KUF_CFG_LOGICAL];
  assign epoch_corr = epoch_table_reg[epoch_sel*DATA_W+`KUF_CFG_CORR];
  assign epoch_weights = weight_table_reg[epoch_sel*SET_WEIGHTS_W+:SET_WEIGHTS_W];

  // Sticky flags and interrupt
  reg [STICKY_W-1:0] sticky_reg;
  reg [STICKY_W-1:0] irq_mask_reg;
  wire [STICKY_W-1:0] sticky_events;
  wire [STICKY_W-1:0] sticky_clear;
  wire [STICKY_W-1:0] irq_mask_merged = (irq_mask_reg & ~strobe_bits[STICKY_W-1:0]) |
      write_bits[STICKY_W-1:0];

  assign sticky_events = {config_full, config_refused, drop_framing, drop_overflow};
  assign sticky_clear  = write_status ? write_bits[STICKY_W-1:0] : {STICKY_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      sticky_reg   <= {STICKY_W{1'b0}};
      irq_mask_reg <= {STICKY_W{1'b0}};
    end else begin
      sticky_reg <= (sticky_reg & ~sticky_clear) | sticky_events;
      if (write_irq_mask) begin
        irq_mask_reg <= irq_mask_merged;
      end
    end
  end

  assign irq = rst_n && |(sticky_reg & irq_mask_reg);

  // Round period and frame selection
  reg [PERIOD_W-1:0] period_reg;
  reg [SEL_WORD_W-1:0] frame_word_reg;
  reg frame_pauli_reg;
  reg [`KUF_STREAM_W-1:0] frame_stream_reg;

  wire [PERIOD_W-1:0] period_merged = (period_reg & ~strobe_bits[PERIOD_W-1:0]) |
      write_bits[PERIOD_W-1:0];
  wire [SEL_WORD_W-1:0] frame_word_merged =
      (frame_word_reg & ~strobe_bits[`KUF_FSEL_WORD_MSB:`KUF_FSEL_WORD_LSB]) |
      write_bits[`KUF_FSEL_WORD_MSB:`KUF_FSEL_WORD_LSB];
  wire frame_pauli_merged = strobe_bits[`KUF_FSEL_PAULI] ? w_data_reg[`KUF_FSEL_PAULI] :
      frame_pauli_reg;
  wire [`KUF_STREAM_W-1:0] frame_stream_merged =
      (frame_stream_reg & ~strobe_bits[`KUF_FSEL_STREAM_MSB:`KUF_FSEL_STREAM_LSB]) |
      write_bits[`KUF_FSEL_STREAM_MSB:`KUF_FSEL_STREAM_LSB];

  always @(posedge clk) begin
    if (!rst_n) begin
      period_reg <= PERIOD_RESET;
      frame_word_reg <= {SEL_WORD_W{1'b0}};
      frame_pauli_reg <= 1'b0;
      frame_stream_reg <= {`KUF_STREAM_W{1'b0}};
    end else begin
      if (write_period) begin
        period_reg <= period_merged;
      end
      if (write_frame_sel) begin
        frame_word_reg   <= frame_word_merged;
        frame_pauli_reg  <= frame_pauli_merged;
        frame_stream_reg <= frame_stream_merged;
      end
    end
  end

  // A period of zero runs the round timer as if it were one.
  assign round_period = {
    {(DATA_W - PERIOD_W) {1'b0}},
    (period_reg == {PERIOD_W{1'b0}}) ? {{(PERIOD_W - 1) {1'b0}}, 1'b1} : period_reg
  };
  assign frame_rd_stream = frame_stream_reg;
  assign frame_rd_pauli = frame_pauli_reg;
  assign frame_rd_word = frame_word_reg;

  // Counters
  reg  [DATA_W-1:0] windows_reg;
  reg  [DATA_W-1:0] clusters_reg;
  reg  [DATA_W-1:0] grow_steps_reg;
  reg  [DATA_W-1:0] drop_ovf_reg;
  reg  [DATA_W-1:0] drop_frame_reg;
  reg  [DATA_W-1:0] worst_cycles_reg;
  reg  [DATA_W-1:0] worst_window_reg;
  reg  [DATA_W-1:0] leak_rounds_reg;
  wire [DATA_W-1:0] windows_next;

  assign windows_next = windows_reg + {{(DATA_W - 1) {1'b0}}, 1'b1};

  always @(posedge clk) begin
    if (!rst_n || clear_counters) begin
      windows_reg <= {DATA_W{1'b0}};
      clusters_reg <= {DATA_W{1'b0}};
      grow_steps_reg <= {DATA_W{1'b0}};
      drop_ovf_reg <= {DATA_W{1'b0}};
      drop_frame_reg <= {DATA_W{1'b0}};
      worst_cycles_reg <= {DATA_W{1'b0}};
      worst_window_reg <= {DATA_W{1'b0}};
      leak_rounds_reg <= {DATA_W{1'b0}};
    end else begin
      if (stat_window) begin
        windows_reg <= windows_next;
        if (stat_decode_cycles > worst_cycles_reg) begin
          worst_cycles_reg <= stat_decode_cycles;
          worst_window_reg <= windows_next;
        end
      end
      if (stat_cluster) begin
        clusters_reg <= clusters_reg + {{(DATA_W - 1) {1'b0}}, 1'b1};
      end
      if (stat_grow_step) begin
        grow_steps_reg <= grow_steps_reg + {{(DATA_W - 1) {1'b0}}, 1'b1};
      end
      if (drop_overflow) begin
        drop_ovf_reg <= drop_ovf_reg + {{(DATA_W - 1) {1'b0}}, 1'b1};
      end
      if (drop_framing) begin
        drop_frame_reg <= drop_frame_reg + {{(DATA_W - 1) {1'b0}}, 1'b1};
      end
      if (leak_round) begin
        leak_rounds_reg <= leak_rounds_reg + {{(DATA_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // Read channel
  reg               rvalid_reg;
  reg  [DATA_W-1:0] rdata_reg;
  reg  [DATA_W-1:0] read_value;
  wire              read_now;

  assign s_axil_arready = rst_n && !rvalid_reg;
  assign read_now = s_axil_arvalid && s_axil_arready;
  assign s_axil_rvalid = rst_n && rvalid_reg;
  assign s_axil_rdata = rdata_reg;
  assign s_axil_rresp = RESP_OKAY;

  always @(*) begin
    read_value = {DATA_W{1'b0}};
    case (s_axil_araddr)
      `KUF_REG_ID: read_value = `KUF_ID_VALUE;
      `KUF_REG_VERSION: read_value = `KUF_VERSION_VALUE;
      `KUF_REG_STATUS: begin
        read_value[STICKY_W-1:0] = sticky_reg;
        read_value[`KUF_ST_PENDING] = pend_valid_reg;
        read_value[`KUF_ST_BUSY] = busy;
      end
      `KUF_REG_IRQ_MASK: read_value[STICKY_W-1:0] = irq_mask_reg;
      `KUF_REG_CONFIG: read_value = config_reg;
      `KUF_REG_ACTIVE: read_value = active_reg;
      `KUF_REG_ROUND_PERIOD: read_value[PERIOD_W-1:0] = period_reg;
      `KUF_REG_WINDOWS: read_value = windows_reg;
      `KUF_REG_CLUSTERS: read_value = clusters_reg;
      `KUF_REG_GROW_STEPS: read_value = grow_steps_reg;
      `KUF_REG_DROP_OVF: read_value = drop_ovf_reg;
      `KUF_REG_DROP_FRAME: read_value = drop_frame_reg;
      `KUF_REG_WORST_CYC: read_value = worst_cycles_reg;
      `KUF_REG_WORST_WIN: read_value = worst_window_reg;
      `KUF_REG_OBSERVABLES: read_value[2*`KUF_STREAMS-1:0] = observables;
      `KUF_REG_STAGGER: read_value[`KUF_STREAMS*`KUF_LAYER_W-1:0] = stagger_k;
      `KUF_REG_FRAME_SEL: begin
        read_value[`KUF_FSEL_WORD_MSB:`KUF_FSEL_WORD_LSB] = frame_word_reg;
        read_value[`KUF_FSEL_PAULI] = frame_pauli_reg;
        read_value[`KUF_FSEL_STREAM_MSB:`KUF_FSEL_STREAM_LSB] = frame_stream_reg;
      end
      `KUF_REG_FRAME_DATA: read_value = frame_rd_data;
      `KUF_REG_WEIGHTS: read_value = weights_reg;
      `KUF_REG_LEAK_ROUNDS: read_value = leak_rounds_reg;
      default: read_value = {DATA_W{1'b0}};
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid_reg <= 1'b0;
      rdata_reg  <= {DATA_W{1'b0}};
    end else begin
      if (read_now) begin
        rvalid_reg <= 1'b1;
        rdata_reg  <= read_value;
      end else if (s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

endmodule
