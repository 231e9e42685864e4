// Keelung-UF shared widths, fields and encodings
`ifndef KUF_DEFS_VH
`define KUF_DEFS_VH

`include "kuf_sizes.vh"

// Full-size array, the defaults of the array and its testbenches. These are
// plain numbers, because the tile's compares with them pass lint only unsized.
`define KUF_ROWS            18
`define KUF_SLOTS           8
`define KUF_TILES           144
`define KUF_LAYERS          34

// Index widths, wide enough for the full-size build
`define KUF_TILE_W          8
`define KUF_LAYER_W         6
`define KUF_ID_W            13
`define KUF_PORTS           6
`define KUF_LINKS           4

// Port indices (spatial ports name the data qubit between the plaquettes)
`define KUF_PORT_NW         0
`define KUF_PORT_NE         1
`define KUF_PORT_SW         2
`define KUF_PORT_SE         3
`define KUF_PORT_UP         4
`define KUF_PORT_DOWN       5

// Port roles
`define KUF_ROLE_W          2
`define KUF_ROLE_OFF        2'd0
`define KUF_ROLE_NEIGHBOUR  2'd1
`define KUF_ROLE_BOUNDARY   2'd2

// Code and data geometry
`define KUF_DIST_W          5
`define KUF_DIST_MIN        3
`define KUF_DIST_MAX        `KUF_MAX_DISTANCE
`define KUF_DATA_BITS       `KUF_SIZE_DATA_BITS(`KUF_MAX_DISTANCE)
`define KUF_SMALL_DIST_MAX  9
`define KUF_SMALL_ROWS      10
`define KUF_SMALL_SLOTS     4
`define KUF_SMALL_DATA      9
`define KUF_SMALL_DATA_BITS 81

// Vertex-layer word
`define KUF_WORD_W          24
`define KUF_W_ROOT_LSB      0
`define KUF_W_ROOT_MSB      12
`define KUF_W_GROWTH_LSB    13
`define KUF_W_GROWTH_MSB    15
`define KUF_W_FULL_LSB      16
`define KUF_W_FULL_MSB      20
`define KUF_W_DEFECT        21
`define KUF_W_PARITY        22
`define KUF_W_BUSY          23
`define KUF_FULL_W          5
`define KUF_GROWTH_W        3
`define KUF_GROWTH_MAX      3'd7

// Link message
`define KUF_MSG_W           23
`define KUF_M_LAYER_LSB     0
`define KUF_M_LAYER_MSB     5
`define KUF_M_KIND          6
`define KUF_M_ROOT_LSB      7
`define KUF_M_ROOT_MSB      19
`define KUF_M_GROWTH_LSB    20
`define KUF_M_GROWTH_MSB    22
`define KUF_KIND_ROOT       1'b0
`define KUF_KIND_ODD        1'b1

// Edge classes and weights (class order of the WEIGHTS register and of the
// tile's weight input, where slot 0 serves ports NW and SE and slot 1 ports
// NE and SW on the array)
`define KUF_CLASS_NWSE      0
`define KUF_CLASS_NESW      1
`define KUF_CLASS_TIME      2
`define KUF_CLASS_BOUNDARY  3
`define KUF_CLASSES         4
`define KUF_WEIGHT_W        3
`define KUF_CLASS_WEIGHTS_W 12
`define KUF_ALL_WEIGHTS_W   24
`define KUF_WEIGHT_UNIT     3'd2

// Phase commands
`define KUF_CMD_W           3
`define KUF_CMD_NOP         3'd0
`define KUF_CMD_LOAD        3'd1
`define KUF_CMD_MERGE       3'd2
`define KUF_CMD_GROW        3'd4
`define KUF_CMD_PEEL        3'd5

// Access bus operations
`define KUF_ACC_OP_W        2
`define KUF_ACC_READ        2'd0
`define KUF_ACC_MARK        2'd1
`define KUF_ACC_READ_MARK   2'd2
`define KUF_ACC_TOGGLE_PAR  2'd3

// Min tree modes
`define KUF_MIN_DEFECT      1'b0
`define KUF_MIN_BOUNDARY    1'b1

// Tile pipeline depth (the tree depths follow from the build size)
`define KUF_TILE_PIPE_DEPTH 2

// Streams, windows and buffer
`define KUF_STREAMS         4
`define KUF_STREAM_W        2
`define KUF_WIN_MIN         2
`define KUF_SEQ_W           32
`define KUF_ROUND_SLOT_W    `KUF_SIZE_ROUND_SLOT_W(`KUF_MAX_WINDOW)
`define KUF_BUF_DATA_W      256
`define KUF_SMALL_X_LSB     0
`define KUF_SMALL_Z_LSB     40
`define KUF_SMALL_E_LSB     80
`define KUF_LARGE_ROW_X     2'd0
`define KUF_LARGE_ROW_Z     2'd1
`define KUF_LARGE_ROW_E0    2'd2
`define KUF_LARGE_ROW_E1    2'd3
`define KUF_LARGE_ROW_M     2'd3

// Measure-qubit leakage flags in the buffer rows, at the events' tile index.
// Small codes: both bases in the one row. Large codes: X and the first 112 Z
// flags in row 3, the last 32 Z flags above the spill field of the Z row.
`define KUF_SMALL_MX_LSB    161
`define KUF_SMALL_MZ_LSB    201
`define KUF_LARGE_MX_LSB    0
`define KUF_LARGE_MZ_LSB    144
`define KUF_LARGE_MZ_SPLIT  112
`define KUF_LARGE_MZ_TAIL_LSB 177
`define KUF_EPOCHS          4
`define KUF_EPOCH_W         2

// Basis selection
`define KUF_BASIS_W         2
`define KUF_BASIS_X         2'd0
`define KUF_BASIS_Z         2'd1
`define KUF_BASIS_BOTH      2'd2

// AXI widths
`define KUF_AXIS_W          64
`define KUF_AXIL_ADDR_W     12
`define KUF_AXIL_DATA_W     32

// Input packet
`define KUF_IN_TUSER_W      1
`define KUF_IN_FINAL        0

// Output records
`define KUF_OUT_TUSER_W     2
`define KUF_OUT_U_BASIS     0
`define KUF_OUT_U_KIND      1
`define KUF_REC_MASK        1'b0
`define KUF_REC_LOGICAL     1'b1
`define KUF_MASK_BEATS_MAX  5

// Register map
`define KUF_REG_ID          12'h000
`define KUF_REG_VERSION     12'h004
`define KUF_REG_CTRL        12'h008
`define KUF_REG_STATUS      12'h00c
`define KUF_REG_IRQ_MASK    12'h010
`define KUF_REG_CONFIG      12'h014
`define KUF_REG_ACTIVE      12'h018
`define KUF_REG_ROUND_PERIOD 12'h01c
`define KUF_REG_WINDOWS     12'h020
`define KUF_REG_CLUSTERS    12'h024
`define KUF_REG_GROW_STEPS  12'h028
`define KUF_REG_DROP_OVF    12'h02c
`define KUF_REG_DROP_FRAME  12'h030
`define KUF_REG_WORST_CYC   12'h034
`define KUF_REG_WORST_WIN   12'h038
`define KUF_REG_OBSERVABLES 12'h03c
`define KUF_REG_STAGGER     12'h040
`define KUF_REG_FRAME_SEL   12'h044
`define KUF_REG_FRAME_DATA  12'h048
`define KUF_REG_WEIGHTS     12'h04c
`define KUF_REG_LEAK_ROUNDS 12'h050

`define KUF_ID_VALUE        32'h4b554631
`define KUF_VERSION_VALUE   32'h00010003
`define KUF_PERIOD_RESET    16'd575

// CTRL fields
`define KUF_CTRL_CLR_COUNTERS 0

// STATUS fields (sticky bits are write-one-to-clear)
`define KUF_ST_OVERFLOW     0
`define KUF_ST_FRAMING      1
`define KUF_ST_BAD_CONFIG   2
`define KUF_ST_EPOCH_FULL   3
`define KUF_ST_STICKY_W     4
`define KUF_ST_PENDING      8
`define KUF_ST_BUSY         9

// CONFIG fields
`define KUF_CFG_DIST_LSB    0
`define KUF_CFG_DIST_MSB    4
`define KUF_CFG_WIN_LSB     8
`define KUF_CFG_WIN_MSB     13
`define KUF_CFG_BASIS_LSB   16
`define KUF_CFG_BASIS_MSB   17
`define KUF_CFG_CODECAP     20
`define KUF_CFG_ERASURE     21
`define KUF_CFG_CORR        22
`define KUF_CFG_LEAK        23
`define KUF_CFG_STREAMS_LSB 24
`define KUF_CFG_STREAMS_MSB 25
`define KUF_CFG_LOGICAL     28

// WEIGHTS fields: 4-bit field 4 * basis + class, 3-bit weight in its low bits
`define KUF_WEIGHTS_FIELD_W 4
`define KUF_WEIGHTS_RESET   32'h22222222

// FRAME_SEL fields
`define KUF_FSEL_WORD_LSB   0
`define KUF_FSEL_WORD_MSB   3
`define KUF_FSEL_PAULI      8
`define KUF_FSEL_STREAM_LSB 12
`define KUF_FSEL_STREAM_MSB 13

`endif
