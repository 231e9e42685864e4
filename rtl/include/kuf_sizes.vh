// Build sizes, derived from the largest distance and window of a build
`ifndef KUF_SIZES_VH
`define KUF_SIZES_VH

// Full-size build
`define KUF_MAX_DISTANCE 17
`define KUF_MAX_WINDOW 34

// Array
`define KUF_SIZE_ROWS(distance) ((distance) + 1)
`define KUF_SIZE_SLOTS(distance) (((distance) - 1) / 2)
`define KUF_SIZE_TILES(distance) (`KUF_SIZE_ROWS(distance) * `KUF_SIZE_SLOTS(distance))
`define KUF_SIZE_LAYERS(window) (window)
`define KUF_SIZE_DATA_COLS(distance) (distance)
`define KUF_SIZE_DATA_BITS(distance) ((distance) * (distance))

// Tree depth ceil(log4(TILES)), at least one level
`define KUF_SIZE_TREE_DEPTH(distance) \
  ((`KUF_SIZE_TILES(distance) > 4) ? ($clog2(`KUF_SIZE_TILES(distance)) + 1) / 2 : 1)

// Part of the small-code row layout that the array holds
`define KUF_SIZE_SMALL_ROWS(distance) \
  ((`KUF_SIZE_ROWS(distance) < `KUF_SMALL_ROWS) ? `KUF_SIZE_ROWS(distance) : `KUF_SMALL_ROWS)
`define KUF_SIZE_SMALL_SLOTS(distance) \
  ((`KUF_SIZE_SLOTS(distance) < `KUF_SMALL_SLOTS) ? `KUF_SIZE_SLOTS(distance) : `KUF_SMALL_SLOTS)
`define KUF_SIZE_SMALL_DATA(distance) \
  (((distance) < `KUF_SMALL_DATA) ? (distance) : `KUF_SMALL_DATA)

// Buffer: a power of two of round slots per stream, six past the window
`define KUF_SIZE_ROUND_SLOTS(window) (1 << $clog2((window) + 6))
`define KUF_SIZE_ROUND_SLOT_W(window) $clog2(`KUF_SIZE_ROUND_SLOTS(window))
`define KUF_SIZE_BUF_ROWS(window) (`KUF_STREAMS * `KUF_SIZE_ROUND_SLOTS(window))
`define KUF_SIZE_BUF_ADDR_W(window) $clog2(`KUF_SIZE_BUF_ROWS(window))

// Peeling list
`define KUF_SIZE_BFS_DEPTH(distance, window) (`KUF_SIZE_TILES(distance) * (window))

`endif
