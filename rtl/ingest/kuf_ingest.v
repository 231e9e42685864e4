// Syndrome ingest
//
// Beats of one round are collected into section registers, and the round is
// judged (framing, overflow) on its TLAST beat. An accepted round, or the end
// mark of a dropped final packet, then waits in the holding stage until the
// row writer is free. The hand-over to the writer forms the detection events
// by XOR with the stream's reference and ORs the stream's held data-qubit
// leakage flags into the stored flags, so references, held flags and marks
// stay in order.
// A pending set opens its epoch at an accepted first beat, at once without a
// format change and at the format switch otherwise.

`include "kuf_defs.vh"

module kuf_ingest #(
    parameter MAX_DISTANCE = `KUF_MAX_DISTANCE,
    parameter MAX_WINDOW   = `KUF_MAX_WINDOW
) (
    input wire clk,
    input wire rst_n,

    input  wire [    `KUF_AXIS_W-1:0] s_axis_tdata,
    input  wire                       s_axis_tvalid,
    output wire                       s_axis_tready,
    input  wire                       s_axis_tlast,
    input  wire [  `KUF_STREAM_W-1:0] s_axis_tid,
    input  wire [`KUF_IN_TUSER_W-1:0] s_axis_tuser,

    input  wire [  `KUF_DIST_W-1:0] fmt_distance,
    input  wire                     fmt_erasure,
    input  wire                     fmt_leak,
    input  wire [`KUF_STREAM_W-1:0] fmt_streams,
    input  wire [ `KUF_EPOCH_W-1:0] fmt_epoch,
    input  wire                     pend_valid,
    input  wire                     pend_format,
    input  wire [  `KUF_DIST_W-1:0] pend_distance,
    input  wire                     pend_erasure,
    input  wire                     pend_leak,
    input  wire [`KUF_STREAM_W-1:0] pend_streams,
    input  wire                     epoch_free,
    input  wire [ `KUF_EPOCH_W-1:0] epoch_next,
    output wire                     epoch_open,
    output wire                     packet_start,
    output wire [  `KUF_EPOCHS-1:0] ingest_epoch_use,

    output wire                                        bw_valid,
    output wire [`KUF_SIZE_BUF_ADDR_W(MAX_WINDOW)-1:0] bw_addr,
    output wire [                 `KUF_BUF_DATA_W-1:0] bw_data,
    input  wire                                        bw_ready,

    output wire                     rnd_valid,
    output wire [`KUF_STREAM_W-1:0] rnd_stream,
    output wire                     rnd_eor,
    output wire [ `KUF_EPOCH_W-1:0] rnd_epoch,
    output wire                     leak_round,

    output wire                     eor_mark_valid,
    output wire [`KUF_STREAM_W-1:0] eor_mark_stream,

    input wire                     rel_valid,
    input wire [`KUF_STREAM_W-1:0] rel_stream,
    input wire [ `KUF_LAYER_W-1:0] rel_count,

    output wire drop_overflow,
    output wire drop_framing
);

  localparam SLOTS = `KUF_SIZE_SLOTS(MAX_DISTANCE);
  localparam TILES = `KUF_SIZE_TILES(MAX_DISTANCE);
  localparam DATA_COLS = `KUF_SIZE_DATA_COLS(MAX_DISTANCE);
  localparam DATA_BITS = `KUF_SIZE_DATA_BITS(MAX_DISTANCE);
  localparam ROUND_SLOTS = `KUF_SIZE_ROUND_SLOTS(MAX_WINDOW);
  localparam SLOT_INDEX_W = `KUF_SIZE_ROUND_SLOT_W(MAX_WINDOW);
  localparam LARGE_BUILD = (MAX_DISTANCE > `KUF_SMALL_DIST_MAX);
  localparam SMALL_ROWS = `KUF_SIZE_SMALL_ROWS(MAX_DISTANCE);
  localparam SMALL_SLOTS = `KUF_SIZE_SMALL_SLOTS(MAX_DISTANCE);
  localparam SMALL_DATA = `KUF_SIZE_SMALL_DATA(MAX_DISTANCE);
  localparam USED_W = SLOT_INDEX_W + 1;
  localparam BEAT_W = 5;
  localparam X_WORDS = 3;
  localparam E_WORDS = 5;
  localparam SECTION_W = X_WORDS * `KUF_AXIS_W;
  localparam ERASE_W = E_WORDS * `KUF_AXIS_W;
  localparam DIST_COUNT = 8;
  localparam DIST_INDEX_W = 3;
  localparam EVENT_W = 2 * TILES;
  localparam SMALL_EVENTS = `KUF_SMALL_ROWS * `KUF_SMALL_SLOTS;
  localparam SMALL_REF_W = 2 * SMALL_EVENTS;
  localparam SPILL_LSB = TILES;
  localparam SPILL_W = (DATA_BITS > `KUF_BUF_DATA_W) ? DATA_BITS - `KUF_BUF_DATA_W : 1;
  localparam SMALL_HELD_W = (DATA_BITS < `KUF_SMALL_DATA_BITS) ? DATA_BITS : `KUF_SMALL_DATA_BITS;
  localparam MZ_HEAD = (TILES < `KUF_LARGE_MZ_SPLIT) ? TILES : `KUF_LARGE_MZ_SPLIT;
  localparam MZ_TAIL_W = (TILES > `KUF_LARGE_MZ_SPLIT) ? TILES - `KUF_LARGE_MZ_SPLIT : 1;

  // Packet assembly
  reg  [                       BEAT_W-1:0] beat_reg;
  reg                                      pkt_bad_reg;
  reg  [                `KUF_STREAM_W-1:0] pkt_stream_reg;
  reg  [                  `KUF_DIST_W-1:0] pkt_distance_reg;
  reg                                      pkt_erasure_reg;
  reg                                      pkt_leak_reg;
  reg  [                `KUF_STREAM_W-1:0] pkt_streams_reg;
  reg  [                 `KUF_EPOCH_W-1:0] pkt_epoch_reg;
  reg  [                    SECTION_W-1:0] x_section_reg;
  reg  [                    SECTION_W-1:0] z_section_reg;
  reg  [                      ERASE_W-1:0] e_section_reg;
  reg  [                      ERASE_W-1:0] l_section_reg;
  reg  [                    SECTION_W-1:0] mx_section_reg;
  reg  [                    SECTION_W-1:0] mz_section_reg;

  // Holding stage
  reg                                      hold_full_reg;
  reg                                      hold_round_reg;
  reg  [                `KUF_STREAM_W-1:0] hold_stream_reg;
  reg                                      hold_final_reg;
  reg  [                 `KUF_EPOCH_W-1:0] hold_epoch_reg;
  reg  [                 SLOT_INDEX_W-1:0] hold_slot_reg;
  reg  [                  `KUF_DIST_W-1:0] hold_distance_reg;
  reg                                      hold_erasure_reg;
  reg                                      hold_leak_reg;

  // Row writer
  reg                                      write_full_reg;
  reg                                      write_round_reg;
  reg  [                `KUF_STREAM_W-1:0] write_stream_reg;
  reg                                      write_final_reg;
  reg  [                 `KUF_EPOCH_W-1:0] write_epoch_reg;
  reg  [                 SLOT_INDEX_W-1:0] write_slot_reg;
  reg                                      write_large_reg;
  reg  [                              1:0] write_row_reg;
  reg  [                        TILES-1:0] write_x_reg;
  reg  [                        TILES-1:0] write_z_reg;
  reg  [                    DATA_BITS-1:0] write_e_reg;
  reg                                      write_fresh_reg;
  reg  [                        TILES-1:0] write_mx_reg;
  reg  [                        TILES-1:0] write_mz_reg;
  reg                                      write_leak_round_reg;

  // Per-stream state
  reg  [          `KUF_STREAMS*USED_W-1:0] used_reg;
  reg  [    `KUF_STREAMS*SLOT_INDEX_W-1:0] wptr_reg;
  reg  [                 `KUF_STREAMS-1:0] run_open_reg;
  reg  [                 `KUF_STREAMS-1:0] ref_valid_reg;
  reg  [                      EVENT_W-1:0] ref_large_reg;
  reg  [ (`KUF_STREAMS-1)*SMALL_REF_W-1:0] ref_small_reg;
  reg  [                    DATA_BITS-1:0] held_large_reg;
  reg  [(`KUF_STREAMS-1)*SMALL_HELD_W-1:0] held_small_reg;

  // Outputs
  reg                                      rnd_valid_reg;
  reg  [                `KUF_STREAM_W-1:0] rnd_stream_reg;
  reg                                      rnd_eor_reg;
  reg  [                 `KUF_EPOCH_W-1:0] rnd_epoch_reg;
  reg                                      rnd_leak_reg;
  reg                                      mark_valid_reg;
  reg  [                `KUF_STREAM_W-1:0] mark_stream_reg;
  reg                                      drop_overflow_reg;
  reg                                      drop_framing_reg;

  // Format selection at the first beat
  wire                                     beat;
  wire                                     first_beat;
  wire                                     runs_closed;
  wire                                     switch_now;
  wire                                     switch_blocked;
  wire                                     switch_ready;
  wire                                     layout_change;
  wire                                     buffer_empty;
  wire                                     open_now;
  wire                                     pipeline_idle;
  wire [                  `KUF_DIST_W-1:0] beat_distance;
  wire                                     beat_erasure;
  wire                                     beat_leak;
  wire [                `KUF_STREAM_W-1:0] beat_streams;
  wire [                 `KUF_EPOCH_W-1:0] beat_epoch;
  wire [                `KUF_STREAM_W-1:0] beat_stream;
  reg  [                              1:0] section_words;
  reg  [                              2:0] erasure_words;
  wire [                       BEAT_W-1:0] z_base;
  wire [                       BEAT_W-1:0] e_base;
  wire [                       BEAT_W-1:0] l_base;
  wire [                       BEAT_W-1:0] mx_base;
  wire [                       BEAT_W-1:0] mz_base;
  wire [                       BEAT_W-1:0] packet_beats;
  wire                                     beat_beyond;

  assign beat = s_axis_tvalid && s_axis_tready;
  assign first_beat = (beat_reg == {BEAT_W{1'b0}});
  // A format switch also waits for rounds still inside ingest, so that every
  // round of the epoch being reused has reached the window manager before it.
  // A set without a format change opens at any first beat and never waits,
  // because the register block accepts it only while some entry is free, and
  // no packet can take that entry before the opening one.
  assign pipeline_idle = !hold_full_reg && !write_full_reg && !rnd_valid_reg && !mark_valid_reg;
  assign runs_closed = !(|run_open_reg);

  // The small and the large row layout share the buffer rows, and a stream's
  // write pointer carries on across a switch, so a switch between the layouts
  // also waits until no stream holds a buffered round. Rounds are released
  // only after the last write-back of their window.
  assign layout_change = LARGE_BUILD &&
      ((pend_distance > `KUF_SMALL_DIST_MAX) != (fmt_distance > `KUF_SMALL_DIST_MAX));
  assign buffer_empty = !(|used_reg);
  assign switch_ready = epoch_free && pipeline_idle && (!layout_change || buffer_empty);
  assign switch_now = pend_valid && pend_format && runs_closed && switch_ready;
  assign switch_blocked = pend_valid && pend_format && runs_closed && !switch_ready;
  assign open_now = (pend_valid && !pend_format) || switch_now;
  assign packet_start = beat && first_beat;
  assign epoch_open = packet_start && open_now;

  assign beat_distance = !first_beat ? pkt_distance_reg : switch_now ? pend_distance : fmt_distance;
  assign beat_erasure = !first_beat ? pkt_erasure_reg : switch_now ? pend_erasure : fmt_erasure;
  assign beat_leak = !first_beat ? pkt_leak_reg : switch_now ? pend_leak : fmt_leak;
  assign beat_streams = !first_beat ? pkt_streams_reg : switch_now ? pend_streams : fmt_streams;
  assign beat_epoch = !first_beat ? pkt_epoch_reg : open_now ? epoch_next : fmt_epoch;
  assign beat_stream = first_beat ? s_axis_tid : pkt_stream_reg;

  // Section lengths in words
  always @(*) begin
    case (beat_distance)
      5'd13, 5'd15: section_words = 2'd2;
      5'd17: section_words = 2'd3;
      default: section_words = 2'd1;
    endcase
    case (beat_distance)
      5'd9, 5'd11: erasure_words = 3'd2;
      5'd13: erasure_words = 3'd3;
      5'd15: erasure_words = 3'd4;
      5'd17: erasure_words = 3'd5;
      default: erasure_words = 3'd1;
    endcase
  end

  assign z_base = {3'b000, section_words};
  assign e_base = {2'b00, section_words, 1'b0};
  assign l_base = e_base + (beat_erasure ? {2'b00, erasure_words} : {BEAT_W{1'b0}});
  assign mx_base = l_base + {2'b00, erasure_words};
  assign mz_base = mx_base + z_base;
  assign packet_beats = beat_leak ? mz_base + z_base : l_base;
  assign beat_beyond = (beat_reg >= packet_beats);

  // Round decision on the TLAST beat
  wire              last_beat;
  wire              final_mark;
  wire              stream_ok;
  wire              framing;
  wire              overflow;
  wire              accept;
  wire              end_mark;
  wire              length_wrong;
  wire [USED_W-1:0] beat_used;
  wire              transfer;
  wire              write_free;

  assign last_beat = beat && s_axis_tlast;
  assign final_mark = s_axis_tuser[`KUF_IN_FINAL];
  assign length_wrong = (beat_reg != packet_beats - {{(BEAT_W - 1) {1'b0}}, 1'b1});
  assign stream_ok = (beat_stream <= beat_streams);
  assign framing = last_beat && (pkt_bad_reg || length_wrong || !stream_ok);
  assign beat_used = used_reg[beat_stream*USED_W+:USED_W];
  assign overflow = last_beat && !framing && (beat_used == ROUND_SLOTS);
  assign accept = last_beat && !framing && !overflow;
  assign end_mark = last_beat && !accept && final_mark && stream_ok;

  // A new beat may enter while the held entry moves on in the same cycle. The
  // first beat of a format switch waits while every epoch is in use, and at a
  // change of row layout until the buffer is empty.
  assign s_axis_tready = rst_n && (!hold_full_reg || transfer) && !(first_beat && switch_blocked);

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= {BEAT_W{1'b0}};
      pkt_bad_reg <= 1'b0;
      pkt_stream_reg <= {`KUF_STREAM_W{1'b0}};
      pkt_distance_reg <= {`KUF_DIST_W{1'b0}};
      pkt_erasure_reg <= 1'b0;
      pkt_leak_reg <= 1'b0;
      pkt_streams_reg <= {`KUF_STREAM_W{1'b0}};
      pkt_epoch_reg <= {`KUF_EPOCH_W{1'b0}};
    end else if (beat) begin
      if (s_axis_tlast) begin
        beat_reg <= {BEAT_W{1'b0}};
        pkt_bad_reg <= 1'b0;
      end else begin
        if (!beat_beyond) begin
          beat_reg <= beat_reg + {{(BEAT_W - 1) {1'b0}}, 1'b1};
        end
        pkt_bad_reg <= pkt_bad_reg || beat_beyond;
      end
      if (first_beat) begin
        pkt_stream_reg <= s_axis_tid;
        pkt_distance_reg <= beat_distance;
        pkt_erasure_reg <= beat_erasure;
        pkt_leak_reg <= beat_leak;
        pkt_streams_reg <= beat_streams;
        pkt_epoch_reg <= beat_epoch;
      end
    end
  end

  // Section words
  genvar word;
  generate
    for (word = 0; word < X_WORDS; word = word + 1) begin : g_xz_word
      always @(posedge clk) begin
        if (beat && (beat_reg == word) && (word < section_words)) begin
          x_section_reg[word*`KUF_AXIS_W+:`KUF_AXIS_W] <= s_axis_tdata;
        end
        if (beat && (beat_reg == z_base + word) && (word < section_words)) begin
          z_section_reg[word*`KUF_AXIS_W+:`KUF_AXIS_W] <= s_axis_tdata;
        end
        if (beat && beat_leak && (beat_reg == mx_base + word) && (word < section_words)) begin
          mx_section_reg[word*`KUF_AXIS_W+:`KUF_AXIS_W] <= s_axis_tdata;
        end
        if (beat && beat_leak && (beat_reg == mz_base + word) && (word < section_words)) begin
          mz_section_reg[word*`KUF_AXIS_W+:`KUF_AXIS_W] <= s_axis_tdata;
        end
      end
    end
    for (word = 0; word < E_WORDS; word = word + 1) begin : g_e_word
      always @(posedge clk) begin
        if (beat && beat_erasure && (beat_reg == e_base + word) && (word < erasure_words)) begin
          e_section_reg[word*`KUF_AXIS_W+:`KUF_AXIS_W] <= s_axis_tdata;
        end
        if (beat && beat_leak && (beat_reg == l_base + word) && (word < erasure_words)) begin
          l_section_reg[word*`KUF_AXIS_W+:`KUF_AXIS_W] <= s_axis_tdata;
        end
      end
    end
  endgenerate

  // Holding stage
  always @(posedge clk) begin
    if (!rst_n) begin
      hold_full_reg <= 1'b0;
      hold_round_reg <= 1'b0;
      hold_stream_reg <= {`KUF_STREAM_W{1'b0}};
      hold_final_reg <= 1'b0;
      hold_epoch_reg <= {`KUF_EPOCH_W{1'b0}};
      hold_slot_reg <= {SLOT_INDEX_W{1'b0}};
      hold_distance_reg <= {`KUF_DIST_W{1'b0}};
      hold_erasure_reg <= 1'b0;
      hold_leak_reg <= 1'b0;
    end else begin
      if (accept || end_mark) begin
        hold_full_reg <= 1'b1;
        hold_round_reg <= accept;
        hold_stream_reg <= beat_stream;
        hold_final_reg <= final_mark;
        hold_epoch_reg <= beat_epoch;
        hold_slot_reg <= wptr_reg[beat_stream*SLOT_INDEX_W+:SLOT_INDEX_W];
        hold_distance_reg <= beat_distance;
        hold_erasure_reg <= beat_erasure;
        hold_leak_reg <= beat_leak;
      end else if (transfer) begin
        hold_full_reg <= 1'b0;
      end
    end
  end

  // Canonical images: events and measure-qubit flags in tile order, stored
  // flags at 17a + b. The tile muxes map the events at the hand-over and the
  // measure-qubit flags of the same round in the cycle after it, which is
  // never a round's hand-over, because the next round needs two beats.
  wire [DIST_INDEX_W-1:0] hold_index;
  wire [SECTION_W-1:0] map_x_section;
  wire [SECTION_W-1:0] map_z_section;
  wire [DATA_BITS-1:0] data_limit;
  wire [DATA_BITS-1:0] leak_data;
  wire [DATA_BITS-1:0] flag_packet;
  wire [TILES-1:0] raw_x;
  wire [TILES-1:0] raw_z;
  wire [DATA_BITS-1:0] raw_e;

  assign hold_index = hold_distance_reg[DIST_INDEX_W:1] - {{(DIST_INDEX_W - 1) {1'b0}}, 1'b1};
  assign map_x_section = write_fresh_reg ? mx_section_reg : x_section_reg;
  assign map_z_section = write_fresh_reg ? mz_section_reg : z_section_reg;

  genvar tile;
  genvar code;
  genvar position;
  generate
    for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile_map
      wire [DIST_COUNT-1:0] x_pick;
      wire [DIST_COUNT-1:0] z_pick;
      for (code = 0; code < DIST_COUNT; code = code + 1) begin : g_code
        localparam ROW = tile / SLOTS;
        localparam SLOT = tile % SLOTS;
        localparam HALF = code + 1;
        localparam DISTANCE = 2 * code + 3;
        if ((DISTANCE <= MAX_DISTANCE) && (ROW <= DISTANCE) && (SLOT < HALF)) begin : g_in
          assign x_pick[code] = map_x_section[ROW*HALF+SLOT];
          assign z_pick[code] = map_z_section[ROW*HALF+SLOT];
        end else begin : g_out
          assign x_pick[code] = 1'b0;
          assign z_pick[code] = 1'b0;
        end
      end
      assign raw_x[tile] = x_pick[hold_index];
      assign raw_z[tile] = z_pick[hold_index];
    end

    for (position = 0; position < DATA_BITS; position = position + 1) begin : g_data_limit
      wire [DIST_COUNT-1:0] limit_pick;
      for (code = 0; code < DIST_COUNT; code = code + 1) begin : g_code
        localparam DISTANCE = 2 * code + 3;
        assign limit_pick[code] = (position < DISTANCE * DISTANCE);
      end
      assign data_limit[position] = limit_pick[hold_index];
    end

    for (position = 0; position < DATA_BITS; position = position + 1) begin : g_erasure_map
      wire [DIST_COUNT-1:0] e_pick;
      for (code = 0; code < DIST_COUNT; code = code + 1) begin : g_code
        localparam ROW = position / DATA_COLS;
        localparam COL = position % DATA_COLS;
        localparam DISTANCE = 2 * code + 3;
        if ((DISTANCE <= MAX_DISTANCE) && (ROW < DISTANCE) && (COL < DISTANCE)) begin : g_in
          assign e_pick[code] = flag_packet[ROW*DISTANCE+COL];
        end else begin : g_out
          assign e_pick[code] = 1'b0;
        end
      end
      assign raw_e[position] = e_pick[hold_index];
    end
  endgenerate

  // Reference and held flags of the held stream
  wire [EVENT_W-1:0] raw_xz;
  reg [EVENT_W-1:0] ref_canonical;
  reg [SMALL_REF_W-1:0] raw_small;
  reg [SMALL_REF_W-1:0] ref_small_select;
  reg [SMALL_HELD_W-1:0] held_small_select;
  wire [DATA_BITS-1:0] held_select;
  wire hold_ref_valid;
  wire [EVENT_W-1:0] events;
  integer row;
  integer slot;
  integer half;

  assign raw_xz = {raw_z, raw_x};

  always @(*) begin
    case (hold_stream_reg)
      2'd1: begin
        ref_small_select  = ref_small_reg[0*SMALL_REF_W+:SMALL_REF_W];
        held_small_select = held_small_reg[0*SMALL_HELD_W+:SMALL_HELD_W];
      end
      2'd2: begin
        ref_small_select  = ref_small_reg[1*SMALL_REF_W+:SMALL_REF_W];
        held_small_select = held_small_reg[1*SMALL_HELD_W+:SMALL_HELD_W];
      end
      default: begin
        ref_small_select  = ref_small_reg[2*SMALL_REF_W+:SMALL_REF_W];
        held_small_select = held_small_reg[2*SMALL_HELD_W+:SMALL_HELD_W];
      end
    endcase
  end

  always @(*) begin
    ref_canonical = {EVENT_W{1'b0}};
    raw_small = {SMALL_REF_W{1'b0}};
    for (half = 0; half < 2; half = half + 1) begin
      for (row = 0; row < SMALL_ROWS; row = row + 1) begin
        for (slot = 0; slot < SMALL_SLOTS; slot = slot + 1) begin
          raw_small[half*SMALL_EVENTS+row*`KUF_SMALL_SLOTS+slot] =
              raw_xz[half*TILES+row*SLOTS+slot];
          ref_canonical[half*TILES+row*SLOTS+slot] =
              ref_small_select[half*SMALL_EVENTS+row*`KUF_SMALL_SLOTS+slot];
        end
      end
    end
    if (hold_stream_reg == {`KUF_STREAM_W{1'b0}}) begin
      ref_canonical = ref_large_reg;
    end
  end

  generate
    if (DATA_BITS > SMALL_HELD_W) begin : g_held_wide
      assign held_select = (hold_stream_reg == {`KUF_STREAM_W{1'b0}}) ? held_large_reg :
          {{(DATA_BITS - SMALL_HELD_W) {1'b0}}, held_small_select};
    end else begin : g_held_same
      assign held_select = (hold_stream_reg == {`KUF_STREAM_W{1'b0}}) ? held_large_reg :
          held_small_select;
    end
  endgenerate

  assign hold_ref_valid = ref_valid_reg[hold_stream_reg];
  assign events = raw_xz ^ (hold_ref_valid ? ref_canonical : {EVENT_W{1'b0}});

  // Stored flags in packet order: erasures, the round's own data-qubit flags
  // and those held from the stream's previous accepted round
  // Section bits past the largest code are padding
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ERASE_W-DATA_BITS-1:0] section_padding;
  /* verilator lint_on UNUSEDSIGNAL */

  assign section_padding = e_section_reg[ERASE_W-1:DATA_BITS] | l_section_reg[ERASE_W-1:DATA_BITS];
  assign leak_data = hold_leak_reg ? l_section_reg[DATA_BITS-1:0] & data_limit : {DATA_BITS{1'b0}};
  assign flag_packet = (hold_erasure_reg ? e_section_reg[DATA_BITS-1:0] : {DATA_BITS{1'b0}}) |
      leak_data | (hold_ref_valid ? held_select : {DATA_BITS{1'b0}});

  // Row writer
  wire write_last_row;
  wire row_done;
  wire write_finish;
  wire write_large;
  wire [TILES-1:0] flags_mx;
  wire [TILES-1:0] flags_mz;
  wire write_leak_any;

  assign write_large = LARGE_BUILD && (hold_distance_reg > `KUF_SMALL_DIST_MAX);
  assign write_last_row = !write_large_reg || (write_row_reg == `KUF_LARGE_ROW_E1);
  assign row_done = bw_valid && bw_ready;
  assign write_finish = write_full_reg && (write_round_reg ? (row_done && write_last_row) : 1'b1);
  assign write_free = !write_full_reg || write_finish;
  assign transfer = hold_full_reg && write_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_full_reg <= 1'b0;
      write_round_reg <= 1'b0;
      write_stream_reg <= {`KUF_STREAM_W{1'b0}};
      write_final_reg <= 1'b0;
      write_epoch_reg <= {`KUF_EPOCH_W{1'b0}};
      write_slot_reg <= {SLOT_INDEX_W{1'b0}};
      write_large_reg <= 1'b0;
      write_row_reg <= `KUF_LARGE_ROW_X;
      write_fresh_reg <= 1'b0;
    end else begin
      write_fresh_reg <= transfer && hold_round_reg && hold_leak_reg;
      if (transfer) begin
        write_full_reg <= 1'b1;
        write_round_reg <= hold_round_reg;
        write_stream_reg <= hold_stream_reg;
        write_final_reg <= hold_final_reg;
        write_epoch_reg <= hold_epoch_reg;
        write_slot_reg <= hold_slot_reg;
        write_large_reg <= write_large;
        write_row_reg <= `KUF_LARGE_ROW_X;
      end else if (write_finish) begin
        write_full_reg <= 1'b0;
      end else if (row_done) begin
        write_row_reg <= write_row_reg + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (transfer) begin
      write_x_reg <= events[TILES-1:0];
      write_z_reg <= events[EVENT_W-1:TILES];
      write_e_reg <= raw_e;
      write_mx_reg <= {TILES{1'b0}};
      write_mz_reg <= {TILES{1'b0}};
      write_leak_round_reg <= |leak_data;
    end else if (write_fresh_reg) begin
      write_mx_reg <= raw_x;
      write_mz_reg <= raw_z;
      write_leak_round_reg <= write_leak_any;
    end
  end

  // A small row can be written in the cycle its measure-qubit flags are mapped.
  assign flags_mx = write_fresh_reg ? raw_x : write_mx_reg;
  assign flags_mz = write_fresh_reg ? raw_z : write_mz_reg;
  assign write_leak_any = write_leak_round_reg || (write_fresh_reg && ((|raw_x) || (|raw_z)));

  // Row images
  reg [`KUF_BUF_DATA_W-1:0] small_row;
  reg [`KUF_BUF_DATA_W-1:0] large_row;
  integer column;

  always @(*) begin
    small_row = {`KUF_BUF_DATA_W{1'b0}};
    for (row = 0; row < SMALL_ROWS; row = row + 1) begin
      for (slot = 0; slot < SMALL_SLOTS; slot = slot + 1) begin
        small_row[`KUF_SMALL_X_LSB+row*`KUF_SMALL_SLOTS+slot]  = write_x_reg[row*SLOTS+slot];
        small_row[`KUF_SMALL_Z_LSB+row*`KUF_SMALL_SLOTS+slot]  = write_z_reg[row*SLOTS+slot];
        small_row[`KUF_SMALL_MX_LSB+row*`KUF_SMALL_SLOTS+slot] = flags_mx[row*SLOTS+slot];
        small_row[`KUF_SMALL_MZ_LSB+row*`KUF_SMALL_SLOTS+slot] = flags_mz[row*SLOTS+slot];
      end
    end
    for (row = 0; row < SMALL_DATA; row = row + 1) begin
      for (column = 0; column < SMALL_DATA; column = column + 1) begin
        small_row[`KUF_SMALL_E_LSB+row*`KUF_SMALL_DATA+column] = write_e_reg[row*DATA_COLS+column];
      end
    end
  end

  // Erasure image cut or padded to the row width, and its spill field
  wire [`KUF_BUF_DATA_W-1:0] erasure_image;
  wire [        SPILL_W-1:0] spill_flags;

  generate
    if (DATA_BITS > `KUF_BUF_DATA_W) begin : g_spill
      assign erasure_image = write_e_reg[`KUF_BUF_DATA_W-1:0];
      assign spill_flags   = write_e_reg[DATA_BITS-1:`KUF_BUF_DATA_W];
    end else begin : g_no_spill
      assign erasure_image = {{(`KUF_BUF_DATA_W - DATA_BITS) {1'b0}}, write_e_reg};
      assign spill_flags   = {SPILL_W{1'b0}};
    end
  endgenerate

  // Measure-qubit flags of row 3 and the Z tail above the spill field
  reg  [`KUF_BUF_DATA_W-1:0] measure_image;
  reg  [`KUF_BUF_DATA_W-1:0] z_tail_image;
  wire [      MZ_TAIL_W-1:0] mz_tail;

  generate
    if (TILES > `KUF_LARGE_MZ_SPLIT) begin : g_z_tail
      assign mz_tail = flags_mz[TILES-1:`KUF_LARGE_MZ_SPLIT];
    end else begin : g_no_z_tail
      assign mz_tail = 1'b0;
    end
  endgenerate

  always @(*) begin
    measure_image = {`KUF_BUF_DATA_W{1'b0}};
    measure_image[`KUF_LARGE_MX_LSB+:TILES] = flags_mx;
    measure_image[`KUF_LARGE_MZ_LSB+:MZ_HEAD] = flags_mz[MZ_HEAD-1:0];
    z_tail_image = {`KUF_BUF_DATA_W{1'b0}};
    z_tail_image[`KUF_LARGE_MZ_TAIL_LSB+:MZ_TAIL_W] = mz_tail;
  end

  // Erasure flags past position 255 are copied above the events of both basis
  // rows, so the loader needs the basis row and one erasure row per layer.
  always @(*) begin
    large_row = {`KUF_BUF_DATA_W{1'b0}};
    case (write_row_reg)
      `KUF_LARGE_ROW_X: begin
        large_row[TILES-1:0] = write_x_reg;
        large_row[SPILL_LSB+:SPILL_W] = spill_flags;
      end
      `KUF_LARGE_ROW_Z: begin
        large_row = z_tail_image;
        large_row[TILES-1:0] = write_z_reg;
        large_row[SPILL_LSB+:SPILL_W] = spill_flags;
      end
      `KUF_LARGE_ROW_E0: large_row = erasure_image;
      default: large_row = measure_image;
    endcase
  end

  assign bw_valid = write_full_reg && write_round_reg;
  assign bw_addr = write_large_reg ? {write_slot_reg, write_row_reg} : {write_stream_reg, write_slot_reg};
  assign bw_data = write_large_reg ? large_row : small_row;

  // Per-stream slot accounting, run state, references and held flags
  wire [USED_W-1:0] release_count;

  generate
    if (USED_W > `KUF_LAYER_W) begin : g_release_wide
      assign release_count = {{(USED_W - `KUF_LAYER_W) {1'b0}}, rel_count};
    end else if (USED_W == `KUF_LAYER_W) begin : g_release_same
      assign release_count = rel_count;
    end else begin : g_release_narrow
      // A release never exceeds the window, so the top count bits are zero
      /* verilator lint_off UNUSEDSIGNAL */
      wire release_high;
      /* verilator lint_on UNUSEDSIGNAL */
      assign release_count = rel_count[USED_W-1:0];
      assign release_high  = |rel_count[`KUF_LAYER_W-1:USED_W];
    end
  endgenerate

  genvar stream;
  generate
    for (stream = 0; stream < `KUF_STREAMS; stream = stream + 1) begin : g_stream
      localparam [`KUF_STREAM_W-1:0] ID = stream;
      wire beat_hit;
      wire release_hit;
      wire hold_hit;
      wire [USED_W-1:0] used_add;
      wire [USED_W-1:0] used_sub;

      assign beat_hit = (beat_stream == ID);
      assign release_hit = rel_valid && (rel_stream == ID);
      assign hold_hit = transfer && hold_round_reg && (hold_stream_reg == ID);
      assign used_add = {{(USED_W - 1) {1'b0}}, accept && beat_hit};
      assign used_sub = release_hit ? release_count : {USED_W{1'b0}};

      always @(posedge clk) begin
        if (!rst_n) begin
          used_reg[stream*USED_W+:USED_W] <= {USED_W{1'b0}};
          wptr_reg[stream*SLOT_INDEX_W+:SLOT_INDEX_W] <= {SLOT_INDEX_W{1'b0}};
          run_open_reg[stream] <= 1'b0;
          ref_valid_reg[stream] <= 1'b0;
        end else begin
          used_reg[stream*USED_W+:USED_W] <= used_reg[stream*USED_W+:USED_W] + used_add - used_sub;
          if (accept && beat_hit) begin
            wptr_reg[stream*SLOT_INDEX_W+:SLOT_INDEX_W] <=
                wptr_reg[stream*SLOT_INDEX_W+:SLOT_INDEX_W] + {{(SLOT_INDEX_W - 1) {1'b0}}, 1'b1};
          end
          if (last_beat && !framing && beat_hit) begin
            run_open_reg[stream] <= !final_mark;
          end else if (end_mark && beat_hit) begin
            run_open_reg[stream] <= 1'b0;
          end

          // A dropped final packet in the same cycle outranks the hand-over.
          if (end_mark && beat_hit) begin
            ref_valid_reg[stream] <= 1'b0;
          end else if (hold_hit) begin
            ref_valid_reg[stream] <= !hold_final_reg;
          end
        end
      end

      if (stream == 0) begin : g_large_ref
        always @(posedge clk) begin
          if (hold_hit) begin
            ref_large_reg  <= raw_xz;
            held_large_reg <= leak_data;
          end
        end
      end else begin : g_small_ref
        always @(posedge clk) begin
          if (hold_hit) begin
            ref_small_reg[(stream-1)*SMALL_REF_W+:SMALL_REF_W] <= raw_small;
            held_small_reg[(stream-1)*SMALL_HELD_W+:SMALL_HELD_W] <= leak_data[SMALL_HELD_W-1:0];
          end
        end
      end
    end
  endgenerate

  // Notices and drop pulses
  always @(posedge clk) begin
    if (!rst_n) begin
      rnd_valid_reg <= 1'b0;
      rnd_stream_reg <= {`KUF_STREAM_W{1'b0}};
      rnd_eor_reg <= 1'b0;
      rnd_epoch_reg <= {`KUF_EPOCH_W{1'b0}};
      rnd_leak_reg <= 1'b0;
      mark_valid_reg <= 1'b0;
      mark_stream_reg <= {`KUF_STREAM_W{1'b0}};
      drop_overflow_reg <= 1'b0;
      drop_framing_reg <= 1'b0;
    end else begin
      rnd_valid_reg  <= write_finish && write_round_reg;
      rnd_leak_reg   <= write_finish && write_round_reg && write_leak_any;
      mark_valid_reg <= write_finish && !write_round_reg;
      if (write_finish) begin
        rnd_stream_reg <= write_stream_reg;
        rnd_eor_reg <= write_final_reg;
        rnd_epoch_reg <= write_epoch_reg;
        mark_stream_reg <= write_stream_reg;
      end
      drop_overflow_reg <= overflow;
      drop_framing_reg  <= framing;
    end
  end

  // Epochs of rounds inside ingest, from the cycle after the first beat up to
  // the round notice, or up to the TLAST beat of a dropped packet
  genvar epoch;
  generate
    for (epoch = 0; epoch < `KUF_EPOCHS; epoch = epoch + 1) begin : g_epoch_use
      localparam [`KUF_EPOCH_W-1:0] ID = epoch;
      assign ingest_epoch_use[epoch] = (!first_beat && (pkt_epoch_reg == ID)) ||
          (hold_full_reg && hold_round_reg && (hold_epoch_reg == ID)) ||
          (write_full_reg && write_round_reg && (write_epoch_reg == ID)) ||
          (rnd_valid_reg && (rnd_epoch_reg == ID));
    end
  endgenerate

  assign rnd_valid = rnd_valid_reg;
  assign rnd_stream = rnd_stream_reg;
  assign rnd_eor = rnd_eor_reg;
  assign rnd_epoch = rnd_epoch_reg;
  assign leak_round = rnd_leak_reg;
  assign eor_mark_valid = mark_valid_reg;
  assign eor_mark_stream = mark_stream_reg;
  assign drop_overflow = drop_overflow_reg;
  assign drop_framing = drop_framing_reg;

endmodule
