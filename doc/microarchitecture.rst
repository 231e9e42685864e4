Unit interfaces
===============

This page fixes how the units of Keelung-UF talk to each other. The widths,
fields and encodings named here live in ``rtl/include/kuf_defs.vh`` and every
module includes that header. The external behaviour is in the specification
and the interface document; this page is for the RTL.

All units share one clock ``clk`` and one synchronous active-low reset
``rst_n``. A valid/ready pair transfers when both are high at a rising edge.
A "pulse" is high for exactly one cycle. Vectors of per-tile or per-port
signals are packed with element ``i`` at bits ``[i*W +: W]``.

Build sizes
-----------

``kuf_top`` is built for a largest distance and a largest window, its
parameters ``MAX_DISTANCE`` (17) and ``MAX_WINDOW`` (34). Every size below
follows from these two in ``rtl/include/kuf_sizes.vh``, and ``kuf_top`` hands
the units either the two parameters or the sizes derived from them, so no
unit takes a size from the shared header. A smaller build refuses any set
beyond its own size with BAD_CONFIG and otherwise decodes exactly like the
full-size block. The widths of ``kuf_top``'s ports are the same in every
build.

.. csv-table::
   :header: Size, Rule, Full size, "MAX_DISTANCE 5, MAX_WINDOW 10"

   ROWS, MAX_DISTANCE + 1, 18, 6
   SLOTS, (MAX_DISTANCE - 1) / 2, 8, 2
   TILES, ROWS x SLOTS, 144, 12
   LAYERS, MAX_WINDOW, 34, 10
   data bits, MAX_DISTANCE x MAX_DISTANCE, 289, 25
   tree depth, "ceil(log4(TILES)), at least 1", 4, 2
   ACC_LATENCY, 2 x tree depth + tile pipeline (2), 10, 6
   round slots per stream, "smallest power of two holding MAX_WINDOW + 6 rounds", 64, 16
   buffer rows, 4 x round slots, 256, 64
   BFS list, TILES x LAYERS + 1 entries, "4,897", 121
   largest distance (CONFIG), MAX_DISTANCE, 17, 5
   largest window (CONFIG), MAX_WINDOW, 34, 10

More than one stream is allowed at distance 9 and below in every build. The
buffer row stays 256 bits wide, so the small-code row layout below is the
same in every build, and the large-code layout is used only when
MAX_DISTANCE is above 9. The tile, layer and ID fields keep their full-size
widths (``TILE_W``, ``LAYER_W``, ``ID_W``), and only the values change.

.. csv-table::
   :header: Unit, Parameters from kuf_top

   kuf_tile_array, "ROWS, SLOTS, LAYERS, LINK_SLICES"
   kuf_window_manager, "MAX_DISTANCE, MAX_WINDOW, CMD_DEPTH, PIPE_DEPTH, CPL_DEPTH (the tree depth and the tile pipeline)"
   kuf_peel, "MAX_DISTANCE, MAX_WINDOW, ACC_LATENCY, MIN_DEPTH"
   kuf_ingest_path, "MAX_DISTANCE, MAX_WINDOW (and through it kuf_ingest and kuf_syndrome_buffer)"
   kuf_csr, "MAX_DISTANCE, MAX_WINDOW (the CONFIG limits and reset values)"
   kuf_commit, "MAX_DISTANCE, MAX_WINDOW"
   kuf_output, MAX_DISTANCE

The build of distance 5 and W = 10 is the one for the whole-block layout.
``make lint`` and ``make elab`` cover it as ``kuf_top_d5``, and the
top-level harness runs it with ``make test-top-d5-dist`` (the distance-3 and
distance-5 cases) and ``make test-top-d5-limit`` (sets beyond the build).
Its 16 round slots per stream hold fewer rounds than those cases send back to
back, so there the harness sends one round every 575 cycles, the reset round
period (``+round_spacing=575``).
The build of distance 3 and W = 6 is the only one whose trees are one level
deep. ``make lint`` and ``make elab`` cover it as ``kuf_top_d3``, and
``make test-top-d3-dist`` runs the distance-3 cases on it with the same round
spacing, since it also has 16 round slots per stream.
The reference model takes the same two sizes (``kuf::BuildSize``), and
``make test-model`` checks that three builds give the same records for
distances 3 and 5.

The rest of this page gives the full-size numbers.

Conventions fixed here
----------------------

Tile ``t`` sits at row ``r = t / SLOTS`` and slot ``m = t % SLOTS``, so
``t = 8r + m`` at full size.
Its plaquette is ``(i, j) = (r, 2m + 1 + (r even ? 1 : 0))``. Port 0 (NW) is
data qubit ``(i-1, j-1)``, port 1 (NE) is ``(i-1, j)``, port 2 (SW) is
``(i, j-1)`` and port 3 (SE) is ``(i, j)``, all in array data coordinates
(row, column), with array data position ``a * MAX_DISTANCE + b`` for data
qubit ``(a, b)``. Port ``p`` of one tile meets port ``3 - p`` of its neighbour.
Port 4 is the up (newer layer) time edge and port 5 the down time edge.

A spatial port is a neighbour port when its data qubit lies in the code
(``a, b < d``) and the other plaquette holding it is an X stabilizer of the
code, a boundary port when the data qubit lies in the code but the other
plaquette does not, and off otherwise. The up port is off in code-capacity
mode, boundary on the newest loaded layer of a non-final window, off on the
newest layer of a final window and a neighbour port below that. The down port
is off on layer 0 and in code-capacity mode, and a neighbour port otherwise.

Vertex ID is ``1 + TILES * layer + t`` (``1 + 144 * layer + t`` at full
size), and ID 0 is the boundary. Edges of one
vertex are examined in increasing neighbour ID, which gives the fixed order:
boundary ports (in port index order, the up port last among them), then down,
then the neighbour ports 0, 1, 2, 3, then up.

Syndrome buffer rows
--------------------

The buffer is one 256 x 256 single-port RAM. Each stream owns 64 round slots,
and round ``seq`` of a stream lives in slot ``seq % 64``.

* Small codes (distance 9 and below) use one row per round at address
  ``64 * stream + slot``. X events occupy bits ``[0 +: 40]`` at index
  ``4r + m``, Z events bits ``[40 +: 40]`` at the same index in the rotated
  array, and erasure flags bits ``[80 +: 81]`` at index ``9a + b`` in
  physical data-qubit coordinates.
* Large codes (distance 11 and above, stream 0 only) use four rows per round
  at ``4 * slot + k``: row 0 holds X events at tile index ``t``, row 1 Z
  events at ``t``, and row 2 the erasure flags at position ``n = 17a + b``
  (bit ``n``) in physical coordinates. Only distance 17 has positions past
  255, and flag ``n`` of those is stored twice, at bit ``144 + n - 256`` of
  row 0 and of row 1. Row 3 is unused and written as zero.

Every layer load thus takes at most two row reads, the basis row and, with
erasure on, row 2. For example the flag of physical data qubit (16, 5) at
distance 17 is position 277, so it sits at bit 165 of both event rows. The
spill field ``[144 +: 33]`` is zero with erasure off and below distance 17.
The write-back toggles bits below 144 only, so it leaves the spill field
alone.

Events are stored after the XOR with the previous round. Erasure flags are
stored raw and the loader rotates them for the Z basis.

With LEAK on, the flags in the erasure field (small codes), row 2 and the
spill field (large codes) are the stored flags of the specification: the
round's erasure flags, its data-qubit leakage flags and the held flags of the
stream's previous accepted round, ORed at ingest. Every rule above that
writes, spills or reads erasure flags applies when erasure or LEAK is on.
The measure-qubit flags are stored raw at the tile index of their events,
so they are already in tile order for both bases and the loader never
rotates them.

.. csv-table::
   :header: Code, X measure-qubit flags, Z measure-qubit flags

   "small (distance 9 and below)", "bits ``[161 +: 40]`` of the row, index ``4r + m``", "bits ``[201 +: 40]``, index ``4r + m``"
   "large (distance 11 and above)", "row 3 bits ``[0 +: 144]``, tile ``t``", "tiles 0 to 111 in row 3 bits ``[144 +: 112]``, tiles 112 to 143 in row 1 bits ``[177 +: 32]`` (tile ``t`` at bit ``177 + t - 112``)"

A distance-9 round then fills 241 of its 256 bits. The measure-qubit flags
are zero with LEAK off. The write-back toggles event bits only, so it
leaves every flag alone. A large code with LEAK on reads three rows per
layer (the basis row, row 2 and row 3), and a small code still reads one.

The two layouts share the rows. Large slot ``s`` takes rows ``4s`` to
``4s + 3``, which are small slots ``4s % 64`` to ``4s % 64 + 3`` of stream
``s / 16``, and a stream's write pointer carries on across a format switch.
A round of one layout could then land on rows that rounds of the other
still hold, so ingest opens a switch between the layouts only once no stream
holds a buffered round (see "Ingest"). For example, after a distance-11 run
of rounds 0 to 11 the next round, at distance 9, belongs in row 12. That is
row 0 of large slot 3, which holds the X events of round 3 until the final
window of rounds 0 to 11 has been decoded in both bases.

Tile array
----------

``kuf_tile_array`` has parameters ``ROWS`` (18), ``SLOTS`` (8), ``LAYERS``
(34) and ``LINK_SLICES`` (0). ``TILES = ROWS * SLOTS``,
``DATA_ROWS = ROWS - 1`` and ``DATA_COLS = 2 * SLOTS + 1``.

.. csv-table::
   :header: Port, Dir, Width, Meaning

   cfg_distance, in, DIST_W, distance of the window (held from LOAD to the end of PEEL)
   cfg_layers, in, LAYER_W, layers loaded in this window (1..34)
   cfg_commit_layers, in, LAYER_W, layers of the commit region (0..34)
   cfg_final, in, 1, closed window (no open time boundary)
   cfg_time_edges, in, 1, phenomenological mode (time edges on)
   cfg_basis, in, 1, "basis of the window (0 X, 1 Z)"
   cfg_weights, in, CLASS_WEIGHTS_W, "the four class weights of the window's basis in class order NWSE, NESW, TIME, BOUNDARY, class ``c`` at bits ``3c + 2 : 3c``"
   cmd_valid, in, 1, phase command pulse
   cmd_code, in, CMD_W, LOAD / MERGE / GROW / PEEL (code 3 is unused)
   load_valid, in, 1, one layer on the load bus
   load_layer, in, LAYER_W, layer being loaded
   load_defect, in, TILES, detection events in tile order
   load_erasure, in, DATA_ROWS*DATA_COLS, erasure image of the basis in array data positions
   load_time_erasure, in, TILES, "time-erasure bit of every tile, the up edge of the layer erased by a measure-qubit leakage flag"
   acc_valid, in, 1, access request
   acc_op, in, ACC_OP_W, READ / MARK / READ_MARK / TOGGLE_PAR
   acc_layer, in, LAYER_W, target layer
   acc_tile, in, TILE_W, target tile
   acc_resp_valid, out, 1, response to a READ or READ_MARK (fixed latency ACC_LATENCY)
   acc_resp_word, out, WORD_W, target vertex-layer word as read
   acc_resp_down_full, out, 1, "full bit of the target's down edge, the up bit of layer ``acc_layer - 1`` (0 for layer 0)"
   acc_resp_far_visited, out, PORTS, busy bit of the far vertex of each edge (0 for boundary/off)
   acc_resp_role_edge, out, PORTS, edge exists (role is not off)
   acc_resp_role_boundary, out, PORTS, edge ends on the boundary
   min_mode, in, 1, DEFECT (unvisited commit-region defect) or BOUNDARY (unvisited vertex with a full boundary edge)
   min_valid, out, 1, a candidate exists (registered tree; updated every cycle)
   min_layer, out, LAYER_W, smallest candidate layer
   min_tile, out, TILE_W, its tile (ties on layer go to the lower tile)
   token_valid, out, 1, pending parity token
   token_root, out, ID_W, root ID the token is sent to
   token_ready, in, 1, token accepted
   cpl_active, out, 1, completion tree root: any activity (tiles, links, tree nodes)
   cpl_odd, out, 1, completion tree root: an odd root exists

Exported localparams: ``CMD_DEPTH``, ``PIPE_DEPTH``, ``CPL_DEPTH``,
``ACC_LATENCY``, ``MIN_DEPTH``. ``kuf_top`` derives the same depths from the
build size (see "Build sizes") and passes them to the window manager and the
peeling engine.

Every tree of the array has fan-out or fan-in four and a register at every
level, so each one is ``LEVELS = ceil(log4(TILES))`` registers deep: four for
the full array (144, 36, 9, 3, 1) and two for the 3x3x4 instance. The
command tree carries the command, the configuration, the load and access
fields and ``min_mode`` to every tile through the same number of registers,
so fields that enter the array in one cycle reach every tile together. The
per-tile load data (``load_defect``, ``load_erasure`` and
``load_time_erasure``) only needs the same delay and runs through a plain
pipeline, so a tile's time-erasure bit arrives in the same cycle as its
defect bit. Each tile takes the erasure bits of its four spatial ports from
the array data positions given in "Conventions fixed here", and a port
outside the image reads zero.

The weights reach the tiles in the tile frame. ``cfg_weights`` comes in the
physical class order of the window's basis, and the Z graph's rotation swaps
the two diagonals on the array, so for ``cfg_basis`` = 1 the array swaps
classes 0 and 1 before the command tree. The swapped weights then travel the
command tree with the other ``cfg_*`` fields and are registered at every
level like them. The window manager changes ``cfg_*`` only between decodes,
so no tile sees the weights change inside a phase.

Every tile is the same netlist, so whatever depends on its position reaches
it on pins. The decoder ``kuf_tile_decode`` works these out once per row and
once per plaquette column and registers them, so each decoder flop drives one
row of ``SLOTS`` tiles or one column of ``ROWS / 2`` tiles. The role flags
compare the row ``r`` and the column ``c = 2 * slot + 1 + (r even)`` with the
configured distance ``d`` and follow ``cfg_distance`` one cycle after it
changes. The distance is held from LOAD to the end of PEEL and a LOAD takes
``CMD_DEPTH`` cycles (at least one) to reach a tile, so the flags are always
settled before a tile uses them.

The role flags are control state and reset low with ``rst_n``. A tile whose
flags are all low sees itself outside the code, so every port is off and it
can neither send nor take an edge while the array comes out of reset. The
flags pick up the distance at the first clock edge after reset is released,
which is the same edge at which the first level of the command tree can take
a LOAD, so the first LOAD still finds them settled. The access selects have
no reset, because a tile reads them only together with the access valid of
the command tree, which is reset.

.. csv-table::
   :header: Decoder output, Per, Set when, Reset

   row_code, row, ``r <= d``, 0
   row_north, row, ``1 <= r <= d`` (the north data row exists), 0
   row_south, row, ``r <= d - 1`` (the south data row exists), 0
   column_code, column, ``c <= d - 1``, 0
   column_west, column, ``c >= 2`` (the west far end lies inside the code), 0
   column_east, column, ``c <= d - 2`` (the east far end lies inside the code), 0
   acc_row, row, "``acc_tile`` lies in ``[r * SLOTS, (r + 1) * SLOTS)``", none
   acc_slot, slot, ``acc_tile - r * SLOTS`` equals the slot, none

The access selects travel ``CMD_DEPTH`` registers like the access fields of
the command tree. The first register holds the row select, so the slot
subtraction starts from a register, and the remaining ones only delay. An
array of four tiles or fewer (the 4 x 1 array of a distance-3 build) has one
level, so there the row and slot selects are both worked out from
``acc_tile`` in one cycle and registered once. ``make test-array-d3`` runs
that case. The array gives
each tile the row selects of its own row and the rows above and below, and
the slot selects of its own slot and its west and east far slots
(``slot - 1 + (r even)`` and ``slot + (r even)``). Rows and slots past the edge
of the array read zero. ``make synth-array`` times the decoder together with
the rest of the array.

.. csv-table::
   :header: Localparam, Full array, 3x3x4, Meaning

   CMD_DEPTH, 4, 2, cycles from an array input to every tile's input
   PIPE_DEPTH, 2, 2, tile pipeline: cycles from a tile input to the written layer word and the registered response
   CPL_DEPTH, 4, 2, cycles from a tile's completion flags to ``cpl_active`` and ``cpl_odd``
   ACC_LATENCY, 10, 6, "cycles from ``acc_valid`` to ``acc_resp_valid`` (CMD_DEPTH + PIPE_DEPTH + LEVELS)"
   MIN_DEPTH, 4, 2, cycles from a tile's min leaf to ``min_valid``

A read issued in cycle ``c`` answers in cycle ``c + ACC_LATENCY`` for
exactly one cycle, and all response fields are zero in every other cycle.
A MARK lands in the tile ``CMD_DEPTH + PIPE_DEPTH`` cycles after issue, the
tile updates its min leaf one cycle later, and the min tree shows the result
``MIN_DEPTH`` cycles after that. A change of ``min_mode`` also travels the
command tree, so it takes ``CMD_DEPTH + 1 + MIN_DEPTH`` cycles to show.

The min tree compares layers only. Children are ordered by tile, so a tie
on layer goes to the lower child, and the winning child's number is appended
to the index at each level. The root index is therefore the tile number.

The token tree is a tree of nodes with four children and a two-entry queue
each. A node offers ready to its children only while it has a free entry, so
ready comes from a register and no handshake path crosses a level. A
round-robin pointer per node picks among the children. Tokens take at least
``LEVELS`` cycles to climb, and the order of delivery is not defined.

The completion tree ORs the tiles' ``cpl_active`` and ``cpl_odd``. Each node
of the token tree ORs its occupancy into ``cpl_active`` at the completion
node in the same position, so a token is counted from the tile that reports
it to the window manager that takes it without a gap: a holder nearer the
root never reaches ``cpl_active`` later than the holder it took the token
from. Link slices are not added, because a sender counts as active until it
has seen ``ack`` fall and that covers the whole handshake.

For example, if tile 0 of the full array reports a token while
``token_ready`` is held low, the token climbs to the root node in four
cycles and waits there, and ``cpl_active`` stays high for as long as it
waits.

The array checker (bound to ``kuf_tile_array``) checks the response latency
and the empty response, the response, min and completion trees against a
flat computation over the tile outputs, token conservation (count and root
sum) through the token tree, the four-phase order at every tile port
(boundary cells included), that every link endpoint with ``req`` or ``ack``
high belongs to an active sender, the data held stable from request to
acknowledge at every port, the per-tile acknowledge and scan bounds, the
completion bound of the specification, the shorter bound after LOAD and PEEL
(the two trees and the tile pipeline, given in the test plan) and the rule
that PEEL comes between a decode and the next LOAD. It also rejects the two
settings the window manager never issues, a class weight of 0 and a window
that is not final but commits all its layers (``cfg_commit_layers`` not
below ``cfg_layers``). Both are checked at LOAD and in every cycle up to the PEEL
command, while the settings are held. A load beat may carry a time erasure
only on a layer with an up port, so the checker rejects one in code-capacity
mode and on the newest layer of a final window, where the window manager
clears the bits. Tiles outside the code are not checked, because the tile
ignores the bit there. The end of the peel cannot be seen on
the array's ports, so the cycles after the PEEL command are covered only by
the window manager checker, which holds the basis and weights to
``peel_done``. The erasure and time-erasure images used by the edge rule are
taken from the load beats between LOAD and PEEL only, because a contact beat
carries the loader's stale fields, and an erased time edge is full at rest
whatever its weight. The data-stable checks
read the port slices directly. An earlier form compared the past value of a
copy net declared inside the endpoint loop, which stayed zero in the
Verilator build and made the check fire one cycle after every request.

The formal harnesses ``rtl/formal/kuf_array_formal.sv`` (the 3x3x4 array)
and ``rtl/formal/kuf_tile_formal.sv`` (one tile at a free position of a 3 x 3
array, its pins driven by the array's own decoder) run under SymbiYosys
(``make formal``, scripts ``formal/kuf_array.sby``, ``formal/kuf_tile.sby``
and ``formal/kuf_completion.sby``). Their inputs are free within the rules
the window manager keeps (``rtl/formal/kuf_formal_rules.sv``): one legal
configuration held from reset, LOAD first and then every layer in order,
only LOAD, MERGE, GROW and PEEL as commands, commands only after the
completion rule has seen the array quiet, PEEL before the next LOAD, load
beats of any loaded layer after PEEL (the contact jobs), READ and READ_MARK
only after PEEL, and never a load and an access in one cycle. The
time-erasure input is free on every layer, ports without an up edge
included, and every task still gives its expected result. The
layer stores are clock gated, so the proofs run with multiple clocks and a
helper forces the clock to toggle at every solver step (two steps per
cycle). The completion tasks instead read a model in which
``formal/ungate.tcl`` turns every clock gate into a flip-flop enable, at one
step per cycle. Each property is one immediate assertion there, and its
concurrent twin runs in simulation (``make formal-sim``).

.. csv-table::
   :header: Task, Property, Method, Concurrent twin

   formal-handshake, "four-phase order and stable data at both ends of every tile port (completion lemmas assumed)", k-induction (8 steps), "link checker and array checker"
   formal-root, "a stored root never rises except by a LOAD write", k-induction (6 steps), "tile checker, and the array checker through the access bus"
   formal-completion_tree, "the completion root reports every active tile and busy tree node within the tree depth", k-induction (12 steps), array checker
   formal-tile_ack, "while its inputs rest, a tile acknowledges a request within 8 cycles", PDR (unbounded), "array checker (``a_ack_in_time``)"
   formal-tile_progress, "while nothing arrives, an active tile takes its next scan within 14 cycles", PDR (unbounded), "array checker (``a_scan_in_time``)"
   "formal-cpl_lemmas, formal-cpl_lemmas_s1", "the completion lemmas, and the root low from cycle 7 of rest after LOAD and PEEL (contact beats count as inputs), links with no slice or one", k-induction (12 steps), "completion checker, and the array checker for every size (``a_load_peel_completion``)"
   "formal-cpl_grow, formal-cpl_grow_s1", "at rest in GROW no tile measure rises or exceeds its maximum, and one falls at least every second cycle until the array is still", k-induction (6 and 8 steps), completion checker

On the 3 x 3 x 4 array the bound after LOAD and PEEL is proved. GROW now
floods the odd flag to the neighbours as it grows, so its tiles no longer
finish on their own. Its bound follows from the proved tile measures by a
sum over the nine tiles that was done by hand, as the ODD bound did before.
In the measure a vertex with neither parity nor busy weighs two vertex
weights, because it may still turn odd and then be scanned, and an odd
vertex that is not yet busy or scanned weighs one. Each vertex is scanned
once, since the scan sets busy and a message sets parity only while parity
and busy are both clear. These proofs were made on the weighted tile, with
the class weights free. A read or a contact job now loads the message
register, so ``formal-handshake`` assumes the completion lemmas, which show
that neither meets a pending message, and make runs it after
``formal-cpl_lemmas``. The MERGE bound is argued
from the hop and scan counts of the specification together with
``tile_ack`` and ``tile_progress``, and is checked in simulation only
(``a_bounded_completion``). Run times and results are in the test plan.

The ``reach_*`` tasks must fail: they show that under the same assumptions a
message is acknowledged, a root decreases, activity lasts eight cycles past
the last input, a tile waits for a scan, the root is still active in cycle 6
of rest after LOAD or PEEL, GROW is not yet still in cycle 8 of rest and,
on a one-layer window, a GROW cycle passes with no tile measure falling, so
the proofs above are not vacuous.

Tile
----

``kuf_tile`` has the size parameters ``LAYERS`` and ``TILES`` and no
position parameter, so one netlist serves every position of the array. It
takes the broadcast signals above after the command tree (``cfg_layers``,
``cfg_commit_layers``, ``cfg_final``, ``cfg_time_edges``, ``cfg_weights``,
``cmd_*``, ``load_valid``, ``load_layer``, its own ``load_defect`` and
``load_time_erasure`` bits, ``load_erasure[3:0]`` for its four spatial
ports, ``acc_valid``, ``acc_op``,
``acc_layer``) and the ``min_mode`` bit, and its position pins from the
decoder of the array.

.. csv-table::
   :header: Position pin, Width, Meaning

   id_base, TILE_W, own ID of layer 0 (``1 + r * SLOTS + slot``)
   row_code, 1, decoder flag of the tile's row
   row_north, 1, decoder flag of the tile's row
   row_south, 1, decoder flag of the tile's row
   column_code, 1, decoder flag of the tile's plaquette column
   column_west, 1, decoder flag of the tile's plaquette column
   column_east, 1, decoder flag of the tile's plaquette column
   acc_row_north, 1, access row select of the row above
   acc_row_own, 1, access row select of the tile's row
   acc_row_south, 1, access row select of the row below
   acc_slot_west, 1, access slot select of the west far slot
   acc_slot_own, 1, access slot select of the tile's slot
   acc_slot_east, 1, access slot select of the east far slot

The tile is inside the code when ``row_code`` and ``column_code`` are both
set, and otherwise all six of its ports are off. Inside the code a north
port exists when ``row_north`` is set and a south port when ``row_south`` is
set. An existing port is a neighbour port when the flag of its side
(``column_west`` or ``column_east``) is set and a boundary port otherwise, so
rows never end an edge on the boundary. The tile is the access target when
its own row and slot selects are set, and it faces the target through port
``p`` when the row select above (north ports) or below (south ports) and the
slot select on the side of ``p`` are set.

.. csv-table::
   :header: Port, Dir, Width, Meaning

   cfg_weights, in, CLASS_WEIGHTS_W, "weight slot ``s`` at bits ``3s + 2 : 3s``, in the tile frame (already swapped for Z): slot 0 ports NW and SE, slot 1 ports NE and SW, slot 2 the time edges and the open time boundary, slot 3 every spatial port whose role is boundary"
   lo_req, out, 4, link out request per spatial port
   lo_data, out, 4*MSG_W, link out message per port
   lo_ack, in, 4, link out acknowledge
   li_req, in, 4, link in request per port
   li_data, in, 4*MSG_W, link in message
   li_ack, out, 4, link in acknowledge
   resp_valid, out, 1, this tile is the target of a READ/READ_MARK
   resp_word, out, WORD_W, target word (0 when not the target)
   resp_down_full, out, 1, "target's down full bit, the up bit of layer ``acc_layer - 1`` (0 for layer 0)"
   resp_far_visited, out, PORTS, contribution to far visited marks
   resp_role_edge, out, PORTS, target's edge-exists mask
   resp_role_boundary, out, PORTS, target's boundary mask
   min_valid, out, 1, leaf of the min tree
   min_layer, out, LAYER_W, first candidate layer of this tile
   tok_valid, out, 1, pending token
   tok_root, out, ID_W, token root
   tok_ready, in, 1, token accepted
   cpl_active, out, 1, tile active
   cpl_odd, out, 1, tile holds an odd root

The response signals are zero when the tile contributes nothing, so the
response tree is a plain OR. The root and growth of ``resp_word`` come from
the tile's message register, which a read of the tile's own word loads, and
are gated with ``resp_valid`` after it. A READ or READ_MARK must therefore
reach a tile only while it has no message, push or token pending, which
holds because only the peeling engine reads, in PEEL, and the tile checker
asserts it. The spatial role bits of the
target are static between LOAD and PEEL, so the tile forms them after the
response register from its role pins. The time entries of
``resp_role_edge`` and the up entry of ``resp_role_boundary`` (the open
time boundary on the top layer of a non-final window with time edges) are
formed from the target's layer and the window's configuration as the read
passes stage 1, and registered. ``resp_word`` holds the target's own
full bits, and ``resp_down_full`` and the time-edge entries of
``resp_far_visited`` come from the target tile itself, so the engine gets
every full bit of the vertex from one tile.

A link message is ``MSG_W`` (23) bits wide:

.. csv-table::
   :header: Bits, Field, Meaning

   "5:0", layer, layer of the sender and the receiver
   6, kind, "ROOT 0 (MERGE), ODD 1 (GROW)"
   "19:7", root, sender's root
   "22:20", growth, "sender's ``g``"

Four-phase handshake: the sender raises ``req`` with data stable,
the receiver raises ``ack`` when it has taken the message, the sender drops
``req``, the receiver drops ``ack``. ``kuf_tile_link`` joins one direction of
two ports through ``LINK_SLICES`` registered ``kuf_link_slice`` stages.
``kuf_boundary_cell`` terminates ports with no neighbour tile.

The port list above is implemented unchanged. The rest of this section
gives what the array, the window manager and the peeling engine need beyond
it.

The tile is a two-stage pipeline over its 34 layer words. Stage 0 picks one
job per cycle and registers it, stage 1 reads the addressed word, updates it
and writes it back through that layer's clock gate. Because the read and the
write sit in the same stage, a job always sees the result of the job before
it, also on the same layer, and no forwarding path is needed. Every bit of a
word, busy included, changes only through that write, so the layer store has
no logic of its own beyond its 34 clock gates, and no command writes a whole
column. ``kuf_tile`` holds the layer store and every register,
``kuf_tile_select`` is the job pick of stage 0 and ``kuf_tile_update`` the
read and update of stage 1. The read picks one of nine groups of four layers
and then one of four lanes. The busy marks of both time neighbours and the up
bit of the layer below come from the neighbouring lanes of the same group,
and only across a group edge from a one-bit pick of their own.

``make tile-area`` maps this one netlist with every position pin left as a
free input and counts its cells less the 816 layer-store flops against the
limit of 1,500, and fails above it. It reported 1,491 cells for the tile of
release 1.0, 1,580 for the first weighted tile, 1,416 for the weighted tile
of release 1.2 and 1,420 with the time-erasure input. The weighted tile got back under the limit by three changes: GROW now
spreads the odd flag and grows in one pass, which removed the busy column's
own next-state logic and made busy a plain bit of the gated word; the
boundary list of the min leaf is the parity column, written by the contact
pass, in place of four role-masked full bits per layer; and the access
response takes root and growth from the message register.

.. csv-table::
   :header: Priority, Job, Taken when

   1, load, "``load_valid`` (a contact job between PEEL and the next LOAD)"
   2, access, the tile is the target, or a neighbour of the target of a READ or READ_MARK
   3, time push, a scan has left a push to layer L+1 or L-1 of its own tile
   4, link message, ``li_req`` is high and not yet acknowledged (lowest port first)
   5, scan, a candidate exists, every output register is free and no scan is in stage 1

Loads and accesses are never refused, so the window manager must never
drive both in one cycle.

A load beat outside the contact pass writes the whole word of its layer:
the own ID as root, growth 0, defect and parity from ``load_defect``, the
full bit of every erased spatial port and the up bit from
``load_time_erasure``. Each erasure counts only on a port the vertex has, so
the up bit is set on a time edge to the layer above or on the open time
boundary of the newest layer of a non-final window, and never in
code-capacity mode, on the newest layer of a final window or outside the
code. Busy is set when any full bit is. The time-erasure bit rides stage 0
in a spare bit of the job's root field, beside the defect and the spatial
erasures. For example, with a time weight of 7, defects on tile 2 in layers
0 and 1 and a time erasure on tile 2 in layer 0, the first MERGE scan of
layer 0 sends its root up, layer 1 finds the down edge full from the up bit
below and takes the root, and the pair is even with no growth step. Messages wait in the link, whose acknowledge rises
the cycle after the message enters stage 1. A scan writes its messages,
pushes and token into one shared register, so it starts only when all four
link ports, both pushes and the token are idle.

.. csv-table::
   :header: Phase, Scan list, A processed vertex
   :widths: 10, 25, 65

   MERGE, busy, "adopts root 0 over a full boundary edge, reports parity on a non-root as a token (dropped for root 0), sends ROOT with its root and ``g`` on every neighbour port and pushes them to its time neighbours, clears busy"
   GROW, parity and not busy, "if its parity is still set: sends ODD on its full neighbour and time edges, raises ``g`` by one (held at 7), sets the full bit of every boundary port whose weight the new ``g`` reaches; then clears parity unless it is a root, and sets busy"

A ROOT message or push is taken as follows. The receiver adds the message's
``g`` to its own and compares the sum with the weight slot of the port. When
the sum reaches the weight and the port's full bit is clear, it sets the bit
and becomes busy. Across a full edge, old or new, it then compares roots
and adopts a smaller one or becomes busy to answer a larger one. The down
edge has no bit in the upper layer, so there a newly full edge only makes
the vertex busy, and its own push down sets the up bit of the layer below.
An ODD receiver sets its odd flag only across a full edge, and only while
its parity and busy bits are both clear, without setting busy. A TOGGLE_PAR
that lands on a vertex that is no longer its own root also sets its busy
bit, so its next MERGE scan passes the parity on as a token. Once MERGE is
quiet no vertex but a root holds parity, which the odd flag and the GROW
list rely on, since both read parity with busy clear and no root check.

A GROW scan sets busy, which takes the vertex off the GROW list, so every
vertex of an odd cluster is found and grows exactly once, which gives the
synchronous rule of the specification. GROW changes no full bit of a
neighbour or time edge, so the flag reaches the same vertices whatever the
order, and after GROW the busy list is exactly the odd vertices of the step.
A quiet MERGE leaves every loaded busy bit clear, so GROW starts with an
empty busy list and PEEL with no visited mark in any loaded layer.

The min leaf searches two lists outside the growth phases. In DEFECT mode it
is the layers below ``cfg_commit_layers`` whose defect or parity bit is set
and whose busy bit is clear, and in BOUNDARY mode the layers below
``cfg_layers`` whose parity bit is set and whose busy bit is clear. Parity is
clear in every loaded layer from the last MERGE on (the quiet MERGE that the
window manager follows with PEEL), so until the contact pass the DEFECT list
sees defects only. The PEEL command sets the tile's contact flag and LOAD clears
it. A load beat while the flag is set is a contact job, which writes the
word's parity bit with the OR of its full bits on boundary-role ports (the
spatial boundary ports, and the up bit on the top layer of a non-final
window with time edges) and changes nothing else, and the tile ignores the
beat's defect, erasure and time-erasure bits. The peeling engine runs this contact pass at
its first boundary root, before it samples in BOUNDARY mode, and has marked
every contact vertex before it samples in DEFECT mode again. A contact beat
has the timing of a MARK.

Vertex IDs are ``1 + TILES * layer + r * SLOTS + slot``, the numbering of
the conventions at full size. The tile adds ``TILES`` times the layer to
``id_base``. A tile outside the code (row above ``d`` or plaquette column
above ``d - 1``) has all six ports off. The conventions alone would give the
tile at column ``d`` a neighbour port towards a tile that sees the same data
qubit as a boundary port.

The scan and the min leaf share one first-set search. While a growth phase
(MERGE or GROW) is current the search alternates between the scan and
a probe for parity on vertices whose busy bit is clear, and ``cpl_odd``
follows the probe. Every loaded parity bit is found once the tile is quiet
after MERGE, which is when the window manager samples the flag. During GROW
``cpl_odd`` is not defined. Outside the
growth phases ``cpl_odd`` is low, and the min leaf is searched in every
cycle. ``min_valid`` is low during the growth phases. Layers at or above
``cfg_layers`` are never loaded, so a search result counts only when its
layer is below ``cfg_layers`` (``cfg_commit_layers`` for the defect min
mode).

.. csv-table::
   :header: Event at the tile inputs in cycle t, Effect

   READ or READ_MARK, response registered in cycle t + 2
   MARK or TOGGLE_PAR, word written at the end of cycle t + 1; responses to requests from cycle t + 1 on show it
   command, phase set in t + 1; ``cpl_active`` shows the new work from t + 2
   growth command, scan in t + 1 and probe in t + 2; ``cpl_odd`` follows the new phase from t + 3
   any job, ``cpl_active`` stays high from t + 2 until its work and messages are done

Commands arrive with stage 1 empty, which holds after a quiet phase. The
tile checker asserts this for PEEL, the load and access exclusion and the
root monotonicity of every layer. It also asserts that a LOAD write sets the
up bit exactly when the time-erasure bit is set and the vertex has an up
port, and busy exactly when some full bit is set, that a layer word changes
only through its own write, that a contact job changes only the parity bit,
that a GROW scan grows a vertex only while its parity is set and always sets
busy, that an ODD message changes only parity, and only across a full edge
with parity and busy clear, and that a read never meets a pending message,
push or token or a growth scan in stage 1.

Window manager
--------------

``kuf_window_manager`` owns the array's command, load, configuration and
access ports, sequences the phases, delivers tokens, and passes the peeling
engine's accesses and contact beats to the array during PEEL.

.. csv-table::
   :header: Port group, Signals, Meaning

   round notice (from ingest), "rnd_valid, rnd_stream, rnd_eor, rnd_epoch", a round is fully written into its slot (pulse)
   end mark (from ingest), "eor_mark_valid, eor_mark_stream", a dropped final packet: the newest buffered round of the stream becomes end of run unless it already is one or the stream holds no round of an open run
   release (to ingest), "rel_valid, rel_stream, rel_count", rounds freed after the last basis of a window has written back (pulse)
   buffer read, "br_valid, br_addr, br_ready, br_rdata_valid, br_rdata", loader reads (data one cycle after acceptance)
   write-back done (from buffer), "wb_done, wb_done_stream, wb_done_basis", the write-back of a window is complete
   epoch table (to/from csr), "epoch_sel, epoch_distance, epoch_window, epoch_basis, epoch_codecap, epoch_erasure, epoch_leak, epoch_logical, epoch_corr, epoch_weights[ALL_WEIGHTS_W]", combinational read of the epoch table
   window settings (to array), "cfg_distance, cfg_layers, cfg_commit_layers, cfg_final, cfg_time_edges, cfg_basis, cfg_weights[CLASS_WEIGHTS_W]", "held from LOAD to the end of PEEL; ``cfg_basis`` (1 bit) is the basis being decoded and ``cfg_weights`` its four class weights from ``epoch_weights`` (fields ``4 * basis`` to ``4 * basis + 3``) in class order, not swapped"
   load (to array), "load_valid, load_layer, load_defect[TILES], load_erasure[DATA_BITS], load_time_erasure[TILES]", "one beat per layer in LOAD, in layer order, and the contact beats in PEEL"
   epoch use (to csr), epoch_in_use[EPOCHS], "epochs carried by rounds that have had their notice and whose last record has not been sent, registered once after the sent pointers so that the register block sees a record sent in cycle ``t`` from cycle ``t + 3``"
   sent (from output), "sent_valid, sent_stream, sent_seq", "pulse in the cycle after the last beat of a round's last record left ``m_axis``"
   round timer, round_period (from csr), cycles per round for the stagger time base
   stagger (to csr), "stagger_k[4*LAYER_W]", k of each stream's current run
   peel control, "peel_start, peel_done", start the engine once the array has grown; done when its last edge is handed to commit
   peel access, "peel_acc_valid, peel_acc_op, peel_acc_layer, peel_acc_tile", passed to the array in PEEL
   peel contact, "peel_contact_valid, peel_contact_layer", contact beats of the engine; in PEEL the beat drives ``load_valid`` and ``load_layer`` in the same cycle
   descriptor (to commit), "desc_valid, desc_ready, desc_stream, desc_basis, desc_last_basis, desc_first_seq, desc_layers, desc_commit_layers, desc_final, desc_first_of_run, desc_distance, desc_logical, desc_corr", "one per decoded window at peel start; ``desc_last_basis`` marks the last basis of the window (Z with basis both), whose records complete its committed rounds; ``desc_corr`` is high for both bases of a correlated window (its epoch has CORR on, so its basis is both)"
   mark read (to/from commit), "mark_rd_valid, mark_rd_layer[LAYER_W], mark_rd_last, mark_rd_data[DATA_BITS]", "the loader's reads of the X window's mask rows during the Z LOAD of a correlated window, one per layer; no ready, the commit unit serves a read in the cycle it is given and ``mark_rd_data`` holds the row in the next cycle; ``mark_rd_last`` comes with the read of the window's last layer"
   fold report (from commit), marks_ready, "high from the cycle after the commit unit has folded the last edge of a correlated X window through the cycle of ``mark_rd_last``; the Z LOAD of a correlated window waits for it"
   statistics (to csr), "stat_window, stat_decode_cycles, stat_grow_step", window done pulse with its load-to-last-correction cycles; pulse per GROW phase
   newest window (from csr), "newest_window[LAYER_W]", window size of the newest epoch, the modulus of the stagger's phase counter

The newest-window input was added to the original port list because the
stagger's phase counter wraps at half the window size of the newest epoch,
which the epoch table read port cannot give at the same time as the window
being selected. The register block drives it from its newest set.

Basis fields (``desc_basis``, ``wb_done_basis``, ``epoch_basis``) are
``BASIS_W`` wide, ``rel_count`` is ``LAYER_W``, ``desc_first_seq`` is
``SEQ_W`` and ``round_period`` and ``stat_decode_cycles`` are
``AXIL_DATA_W``. Only the low 16 bits of ``round_period`` are used, and the
decode length saturates at 2^20 - 1 cycles. The parameters ``CMD_DEPTH``, ``PIPE_DEPTH`` and
``CPL_DEPTH`` must be set from the array's localparams of the same names.

The unit is split in four. The stream unit (``kuf_wm_streams`` with
``kuf_wm_stagger``) counts each stream's buffered rounds from its commit
pointer and keeps one end-of-run bit per slot and the epoch and stagger of
every buffered round in a 256-entry slot RAM. It visits the streams in turn,
and for each it takes a snapshot of the count and end-of-run bits, reads the
epoch of the round at the pointer, and turns a ready window into a job. The
pointer moves when the job is taken, so a window's extent is fixed then. The
sequencer (``kuf_wm_sequencer``) runs one basis of one job at a time, the
loader (``kuf_wm_loader``) streams the rows out of the buffer, and the token
unit (``kuf_wm_tokens``) turns parity tokens into TOGGLE_PAR accesses through
``kuf_vertex_split``.

A window basis runs as follows.

1. The sequencer waits until the write-back of the stream's previous window
   of this basis is done (and for the Z basis of a correlated window also
   for the commit unit's fold report, see below), then issues LOAD and starts
   the loader.
2. The loader reads one row per layer in the odd buffer slots, so a layer
   takes two cycles. A large code with erasure or LEAK on reads row 2 after
   the basis row (four cycles), and at distance 17 takes the flags past
   position 255 from the spill field of the basis row. With LEAK on it reads
   row 3 last (six cycles). A small code reads its one row in every mode. A
   beat leaves two cycles after its last row arrives. For distance-17
   windows of 10 layers or more, ``make test-wm`` measures at most 4.2
   cycles per layer, fill included, with erasure and 6.2 with LEAK on.
3. MERGE is issued ``PIPE_DEPTH + 1`` cycles after the last load beat, so the
   last layer write has left the tile pipeline before the busy scan starts.
4. A quiet MERGE is followed by GROW if ``cpl_odd`` is high and by PEEL
   otherwise. A quiet GROW is always followed by MERGE, because ``cpl_odd``
   is not defined after GROW. Each growth step therefore takes two phases.
5. Once the PEEL phase is quiet the descriptor is offered. ``peel_start``
   pulses the cycle after the descriptor is taken, and from that cycle until
   the cycle after ``peel_done`` the peeling engine owns the access bus.
6. During the peel the engine can send its contact pass, one beat a layer
   on ``peel_contact_valid`` and ``peel_contact_layer``. The unit ORs the
   beat into ``load_valid`` and drives its layer on ``load_layer`` without a
   register, so a beat reaches the array in the cycle the engine sends it,
   as its accesses do. ``load_defect``, ``load_erasure`` and
   ``load_time_erasure`` keep the loader's last beat, which the tiles ignore
   for a contact job. The loader is idle in PEEL, so the two never meet.

A phase ends in the cycle in which the completion root, the token root and
the token unit have been quiet for ``CPL_DEPTH`` cycles, counting only from
``CMD_DEPTH + PIPE_DEPTH + CPL_DEPTH`` cycles after the last command or
toggle left the unit. A phase with no activity therefore lasts
``CMD_DEPTH + PIPE_DEPTH + 2 * CPL_DEPTH`` cycles from command to command.
The quiet count is never shorter than two cycles, because ``cpl_odd``
reaches the root one cycle after the holdoff (see the tile events above).
With one-level trees (``CPL_DEPTH`` of 1, only the distance-3 build) a
single quiet cycle would end MERGE on the previous phase's odd flag, so
there the phase lasts one cycle longer.
The window manager testbench (``make
test-wm``) checks this length, the phase order and the load rates above
against behavioural models of the buffer, the array, the peeling engine and
the commit unit. Its engine model sends a contact pass in about half the
windows, and the testbench checks that every contact beat reaches the load
bus with its own layer and the loader's data unchanged. The window manager
checker asserts that a contact beat comes only in the sequencer's peel state,
never with a loader beat, and only for a loaded layer.

.. csv-table::
   :header: Event, Timing

   token taken, every cycle outside PEEL and reset (``token_ready`` is low in both); ID 0 is dropped
   TOGGLE_PAR, three cycles after its token was taken
   round notice, counted and its stagger shown three cycles later; the phase counter is read in the cycle after the notice
   end mark, applied in order with the notices; with a notice of the same stream in the same cycle it marks the new round
   release, two cycles after ``wb_done`` of the window's last basis
   ``stat_window``, one cycle after ``peel_done``; ``stat_decode_cycles`` counts from the cycle LOAD leaves to the ``peel_done`` cycle

The buffer must answer every descriptor with exactly one ``wb_done``,
including final windows and empty masks, because the next LOAD of that
stream and basis waits for it. The first window of a run uses the stagger of
its first round, which was computed with the window size of that round's
epoch, so it is always below ``W/2``.

Correlated windows
~~~~~~~~~~~~~~~~~~

The stream unit takes ``epoch_corr`` into the job with the other settings of
the window's epoch, and the sequencer keeps it for both bases of the window
and shows it on ``desc_corr``. The sequencer takes it only together with
basis both. The register block already refuses CORR with a single basis, but
such a window would otherwise wait for a fold report that never comes.

For the Z basis of a correlated window the sequencer stays in its write-back
wait until ``marks_ready`` is high as well, and only then issues LOAD and
starts the loader. Every other LOAD waits for its write-back alone, so with
CORR off the unit runs cycle for cycle as it did before correlation.

The loader then reads one mark row per layer. The read of layer ``l`` goes
out in the cycle the last buffer row of that layer is accepted, and the read
of the last layer carries ``mark_rd_last``. For a large code that row is the
basis row, or row 2 with erasure on, or row 3 with LEAK on.
``mark_rd_data`` arrives in the next cycle together with that row, and the
row capture ORs it into the layer's physical flags, so the Z basis rotation
places flags and marks alike. The
commit unit gives the row in physical order ``r * d + c`` of the window's
distance, while the loader keeps flags at the array stride (``17a + b`` at
full size). The capture therefore moves each mark to its array position and
widens the boundary pairs (specification, section "Correlated decoding") on
the way. At distance 17 the flags past position 255 come from the spill field
of the basis row as before, and the marks of those positions join them in
the capture of the layer's last row. The stored flags are loaded whenever
erasure or LEAK is on, so the marks land on top of them. With both off the
flags are zero and the image is the widened marks alone.

As an example, take a distance-3 window whose X records of layer 2 set only
the mask bit of qubit (0, 0), so its mark row for that layer is 0b000000001. The
capture widens it to the pair (0, 0) and (1, 0), and the rotation, which
puts physical ``(r, c)`` at array ``(d - 1 - c, r)``, sends these to array
(2, 0) and (2, 1), bits 34 and 35 of ``load_erasure`` at full size.

A mark read never waits and takes no buffer slot, so the Z LOAD keeps its
rate: 2 cycles per layer, 4 for a large code with erasure and 6 for a large
code with LEAK. The X LOAD and
every window without correlation read no mark.

The window manager checker adds these properties for correlated windows.

.. csv-table::
   :header: Property, Rule

   z_load_after_fold_report, "a LOAD of a correlated Z basis is issued only in a cycle with ``marks_ready`` high"
   load_when_clear, "LOAD follows in the next cycle once the write-back is done and, for a correlated Z basis, ``marks_ready`` is high"
   mark_read_in_z_load, "mark reads only from the LOAD command to the last load beat of a correlated Z basis"
   mark_read_in_order, "one read per layer, from layer 0 up"
   "mark_read_last_flag, mark_last_with_read", "``mark_rd_last`` exactly with the read of the last layer"
   mark_read_every_layer, "every layer read by the last load beat"
   mark_read_with_row, "a mark read only in a cycle in which a buffer read is accepted"
   mark_read_spacing, "no mark reads in consecutive cycles, which the commit unit's record reads rely on"
   marks_widened, "the loader's widened marks equal the checker's own widening of ``mark_rd_data``"
   marks_only_when_read, "no marks reach a row capture except in the cycle after a mark read"

Its cover properties show a Z LOAD held in the write-back wait by a low
``marks_ready`` (``c_z_load_waits_for_fold``), a pair widened from one mark on
the left and on the right (``c_pair_widened_left``,
``c_pair_widened_right``) and a mark on a qubit whose erasure flag is also
set (``c_mark_on_erased_qubit``).

``make test-wm`` runs correlated windows at distances 3 to 17, with erasure
on and off and between windows without correlation. Its commit stand-in
raises ``marks_ready`` 1 to 40 cycles after the ``peel_done`` of the X basis
and lowers it in the cycle after ``mark_rd_last``. It answers each mark read
one cycle later with random mask rows (some never written, none at or above
the commit layers) and drives random data on ``mark_rd_data`` in every cycle
without an answer. The testbench checks every Z load beat against the
rotation of the flags ORed with the widened marks, which it computes on its
own, and checks the timing and order of the reads, that no LOAD or buffer
read of a correlated Z basis comes before ``marks_ready``, and the load
rates. In its scenarios without a correlated epoch it drives
``marks_ready`` with random values, which no window may follow.

Time erasure
~~~~~~~~~~~~

The stream unit takes ``epoch_leak`` into the job beside ``epoch_erasure``,
and the sequencer hands the loader the window's LEAK, noise model and final
bit with ``loader_start``. For each layer the loader sends one time-erasure
bit per tile on ``load_time_erasure``. It is the measure-qubit flag of the
decoded basis for that tile in the layer's round, taken from the buffer row
as it is, because ingest stores these flags at the tile index of their
events. The bit is zero with LEAK off, in code-capacity mode and on the
newest layer of a final window. The newest layer of a window that is not
final keeps its bits, which erase the open time boundary.

A small code finds the flags in its one row at ``4r + m``, like the events.
A large code takes X from row 3 and Z from row 3 up to tile 111, and the Z
flags of tiles 112 to 143 from the Z row, which is read first. For example,
at distance 17 the flags of tile 130 (array row 16, slot 2) are bit 130 of
row 3 for X and bit 177 + 130 - 112 = 195 of the Z row for Z. Row 3 holds
every X flag, so an X layer uses nothing of its basis row above the spill
field.

The window manager checker adds these properties for the load path.

.. csv-table::
   :header: Property, Rule

   time_erasure_off, "no time-erasure bit on a loader beat with LEAK off, in code-capacity mode or on the newest layer of a final window"
   time_erasure_with_beat, "``load_time_erasure`` changes only with a loader beat, so a contact beat keeps it"
   rows_of_layer, "a large code reads its basis row, then row 2 with erasure or LEAK on, then row 3 with LEAK on"
   rows_of_window, "by the last beat the reads of a window number its layers times its rows per layer"

Its cover properties show a time-erasure bit on a beat (``c_time_erasure``),
on the newest layer of a window that is not final
(``c_time_erasure_open_boundary``), flags ignored on the newest layer of a
final window (``c_final_layer_flags_ignored``) and in code-capacity mode
(``c_codecap_flags_ignored``), a read of row 3 (``c_measure_row_read``) and
a Z bit on a tile from 112 up (``c_z_tail_flag``).

``make test-wm`` writes LEAK rounds into its buffer image by the buffer-row
layout, with noise in every bit the layout leaves unused, and computes the
expected time-erasure bits of every beat on its own. Its LEAK scenarios run
windows at distances 3 to 17 in both bases, with erasure on and off, in
code-capacity mode, with correlation and erasure off, and between windows
with LEAK off. At distance 17 some rounds carry every flag of both bases,
the Z flags past tile 111 and the stored flags past position 255 included.
The scenarios fail unless they see time-erasure bits on the newest layer of
windows that are not final, flags ignored on the newest layer of final
windows and in code-capacity mode, and correlated Z decodes with LEAK on and
erasure off in which a qubit is both flagged and marked. The testbench also
checks that consecutive load beats are never further apart than the rate.
With LEAK on it measures 2.2 cycles per layer, fill included, at distance 9
and below, and beats 2 cycles apart. At distance 17 the beats are 6 cycles
apart.

With LEAK off the loader reads the same rows and sends the same beats, cycle
for cycle, as it did before the leakage flags, and its beats carry no
time-erasure bit.

Syndrome buffer
---------------

``kuf_syndrome_buffer`` wraps the RAM and shares its one port on a fixed
schedule of four cycles. Odd cycles belong to the loader, cycle 0 to ingest
and cycle 2 to the write-back read-modify-write. Ingest also gets cycle 2
whenever no write-back needs it.

.. csv-table::
   :header: Signals, Meaning

   "bw_valid, bw_addr, bw_data, bw_ready", ingest row write
   "br_valid, br_addr, br_ready, br_rdata_valid, br_rdata", loader row read
   "wb_valid, wb_ready, wb_stream, wb_slot, wb_basis, wb_large, wb_none, wb_toggle[TILES]", one request per committed window; toggles in tile order for the basis section of the round in wb_slot; wb_none means no write is needed (final window or empty mask)
   "wb_done, wb_done_stream, wb_done_basis", write-back complete (pulse)

.. csv-table::
   :header: Cycle of the frame, Owner, Ready
   :widths: 15, 30, 55

   0, ingest, ``bw_ready`` high
   "1, 3", loader, ``br_ready`` high
   2, write-back, "``bw_ready`` high unless the write-back is waiting for its read or its write"

The frame counter starts at 0 in the first cycle after reset and counts
every cycle. Both ready signals come from the counter and the write-back
state only, never from a valid signal, and both are low in reset.
``wb_slot`` is ``ROUND_SLOT_W`` wide and ``wb_basis`` and ``wb_done_basis``
are ``BASIS_W`` wide.

A write-back request is taken when no other write-back is under way
(``wb_ready`` high), one at a time. The row is ``64 * wb_stream + wb_slot``
for small codes and ``4 * wb_slot`` plus row 0 (X) or row 1 (Z) for large
codes. Toggle ``t`` lands on bit ``t`` of a large row, or on bit ``4r + m``
of the basis section of a small row for tile ``t = 8r + m``. Toggles of tiles
outside rows 0..9 and slots 0..3 are ignored for small codes. We read the row
in the next cycle 2, fold the toggles in during the cycle after, write the
row back in the following cycle 2 and pulse ``wb_done`` in the cycle after
the write. ``wb_done`` therefore comes 6 to 9 cycles after the request is
taken, whatever ingest and the loader do. A request with ``wb_none`` set
touches no row and pulses ``wb_done`` in the cycle after it is taken. The
buffer checker asserts the bound of 9 cycles, the slot owners and the order
of the read and the write.

The reserved cycle costs the loader nothing, because it keeps every odd
cycle, so a layer still takes two cycles, and four for a large code with
erasure. Ingest loses at most two of its write cycles per write-back and
keeps one in every four cycles. For example a distance-9 round is one row
from four input beats, so back-to-back packets never wait for the buffer.
A large code without erasure wants a write in every even cycle at the full
input rate, and each write-back delays it by at most four cycles.

A loader read of a row whose write-back is under way returns the row before
or after the toggles, and the window manager avoids it by waiting for
``wb_done``. ``test-ingest`` keeps the loader reading in every odd cycle,
with ingest also writing four large rows per round in every free even cycle
in one scenario, and checks that every write-back completes within 9 cycles.

Leakage flags
-------------

The leakage flags add the nets below to the ports of the units. Every one is
wired through ``kuf_top``, and none is tied off in any build.

.. csv-table::
   :header: Net, From, To, Width, Meaning

   fmt_leak, kuf_csr, kuf_ingest, 1, "LEAK of the newest epoch, beside ``fmt_erasure``"
   pend_leak, kuf_csr, kuf_ingest, 1, "LEAK of the pending set, beside ``pend_erasure``; a LEAK change makes ``pend_format`` high"
   epoch_leak, kuf_csr, kuf_window_manager, 1, "LEAK of the epoch table entry ``epoch_sel``, beside ``epoch_erasure``"
   leak_round, kuf_ingest, kuf_csr, 1, "pulse with ``rnd_valid`` of a round that carries at least one leakage flag inside the code; the register block counts it in LEAK_ROUNDS"
   "loader_leak, loader_codecap, loader_final", kuf_wm_sequencer, kuf_wm_loader, 1 each, "the window's LEAK, noise model and final bit, sampled with ``loader_start`` like ``loader_erasure``"
   load_time_erasure, "kuf_wm_loader, kuf_window_manager", kuf_tile_array, TILES, "time-erasure bit of every tile for the beat's layer, beside ``load_defect`` and with the same timing; zero in code-capacity mode, on the newest layer of a final window and with LEAK off"
   load_time_erasure, kuf_tile_array, kuf_tile, 1, "the tile's own bit, delayed through the array exactly like ``load_defect``"

Ingest keeps one more per-stream register beside the previous-round
reference: the data-qubit flags of the stream's last accepted round (289 bits
for stream 0, 81 bits for each of streams 1 to 3). It is written at the
hand-over to the row writer, with the reference, and reads as zero while the
reference's valid bit is low, so it follows the reference's rules exactly.
With LEAK on the packet counter runs to 22 beats, so its beat index is five
bits wide.

The loader forms ``load_time_erasure`` from the basis's measure-qubit flags
of the layer's round. For a large code with LEAK on it reads the basis row,
then row 2, then row 3, and the beat leaves after the last of them. Contact
beats in PEEL leave ``load_time_erasure`` at the loader's last beat, and the
tiles ignore it there, as they ignore ``load_erasure``.

At LOAD a tile sets its up full bit from ``load_time_erasure`` and turns busy
when the bit is set, as it does for an erased spatial port. The bit is
ignored for a contact job.

Ingest
------

``kuf_ingest`` takes the ``s_axis_`` port, the current framing format from
the register block (``fmt_distance``, ``fmt_erasure``, ``fmt_leak``,
``fmt_streams``, ``fmt_epoch``), the pending set (``pend_valid``,
``pend_format``, ``pend_distance``, ``pend_erasure``, ``pend_leak``,
``pend_streams``), ``epoch_free`` and ``epoch_next``. It pulses ``packet_start`` in every cycle a first beat is
accepted, and ``epoch_open`` in such a cycle while a set is pending: for a
set without a format change at any first beat, and for a set with one at the
first packet after every stream's last round was final, once some epoch is
free and, at a change of row layout, the buffer is empty, framing that
packet with the pending format. The packet carries the
new epoch in entry ``epoch_next``. ``ingest_epoch_use[EPOCHS]`` shows the epochs
carried by rounds inside ingest, from the cycle after their first beat was
accepted up to and including the cycle of their round notice, or until they
are dropped. It drives the buffer write port, the round notices with
``leak_round``, the end marks, ``drop_overflow`` and ``drop_framing`` pulses,
and takes the release pulses. ``rel_count`` is ``LAYER_W`` wide. ``kuf_ingest_path`` joins
``kuf_ingest`` and ``kuf_syndrome_buffer`` through the row write port and is
the top of the ``kuf_ingest`` build.

A packet passes three stages. The beats are collected into section registers
(three words each for the X and Z events and for the X and Z measure-qubit
flags, five each for the erasure and the data-qubit flags), using the format
chosen at the first beat. On the TLAST beat the round is judged, and an
accepted round or the end mark of a dropped final packet moves to a
one-entry holding stage. When the row writer is free, the holding stage hands
the round over, and in that cycle the sections are mapped to tile order and
XORed with the stream's reference. The writer then offers one row (small
codes) or four rows (large codes, with no flags in rows 2 and 3 when erasure
and LEAK are off) to the buffer, and the round notice follows. Because
references are updated at the hand-over and cleared at the judgement, and
marks travel through the same stages as rounds, every stream sees its
notices, marks and references in packet order.

The stored flags are formed at the hand-over in packet order, as the OR of
the erasure section (with erasure on), the round's data-qubit flags inside
the code (with LEAK on) and the stream's held flags while its reference is
valid, and then mapped once to positions ``17a + b``. The held flags are
kept in packet order too, so they need no mapping of their own, and the same
hand-over writes the round's own data-qubit flags into them. For example, a
distance-5 stream whose round 7 flags data qubit (1, 2) stores that flag
with round 7 and with its next accepted round, and if round 8 is dropped for
overflow, round 9 takes it instead.

The measure-qubit flags go through the same tile muxes as the events, one
cycle later. The cycle after a round's hand-over is never another round's
hand-over, because every valid packet has at least two beats, so we switch
the mux inputs from the event sections to the flag sections for that cycle.
A small row offered in that cycle takes the flags straight from the muxes,
and later cycles take them from the writer's registers. With LEAK off the
muxes never switch and the flag fields are written as zero, so the unit
behaves exactly as it did before the leakage flags.

.. csv-table::
   :header: Event, Timing

   "``drop_overflow``, ``drop_framing``", "the cycle after the TLAST beat"
   "round notice, ``leak_round``", "the cycle after its last row was accepted by the buffer"
   end mark, "in order with the notices, at the earliest three cycles after the TLAST beat"
   "``packet_start``, ``epoch_open``", "combinational, in the cycle the first beat of the packet is taken"
   release, "counted from the next cycle, so a round judged in the cycle of a release still sees the older count"

The stream is taken from ``TID`` of the first beat, and later beats of the
packet may carry any ``TID``. The packet length is counted in beats and
compared with the interface table, and a packet longer than its format is
cut off at that length and dropped for framing when TLAST comes. Each stream
has a count of used slots (0 to 64) and a write pointer, which is the round's
sequence number modulo 64. The window manager keeps the full sequence
numbers.

A stream's run is open after an accepted or overflow-dropped round without
the final mark and closed after any packet with the final mark on a stream
below the configured count. A non-final packet dropped for framing leaves it
alone. ``s_axis_tready`` is low in reset, while the holding stage is full and
the writer cannot take it, and at the first beat of a packet that would
switch the format while every epoch is in use or ingest still holds a round.
A switch between the row layouts (in a build with MAX_DISTANCE above 9,
one of ``pend_distance`` and ``fmt_distance`` at 9 or below and the other
above) also holds that beat until the used count of every stream is zero.
A release comes two cycles after ``wb_done`` of the last basis of a window
and the count drops in the next cycle, so the beat can be taken from the
third cycle after the last ``wb_done``. A release follows the last
write-back of its window, so no write-back is pending by then.
A set without a format change never holds a packet, because the register
block accepts it only while some epoch is free, and no packet can take that
entry before the one that opens the set.

With beats offered in every cycle, ``test-ingest`` measures 3.04 cycles per
3-beat round at distance 3, 4.04 per 4-beat round at distance 9 and 11.11 per
11-beat round at distance 17, all with erasure. With erasure and LEAK it
measures 6.04 per 6-beat round, 8.04 per 8-beat round and 22.11 per 22-beat
round at the same distances. A large code takes at least eight cycles per
round for its four row writes, so its packets shorter than eight beats wait
for the writer.

Peeling engine
--------------

.. csv-table::
   :header: Signals, Meaning

   "start, start_layers, start_commit_layers, done", one window
   "acc_valid, acc_op, acc_layer, acc_tile", requests (through the window manager)
   "contact_valid, contact_layer", contact pass beats (through the window manager onto the array's load bus)
   "resp_valid, resp_word, resp_down_full, resp_far_visited, resp_role_edge, resp_role_boundary", responses from the array
   "min_mode, min_valid, min_layer, min_tile", min tree
   "edge_valid, edge_ready, edge_end, edge_layer, edge_tile, edge_port", corrections: the parent edge of a vertex (layer, tile, port as seen from that vertex); a beat with edge_end closes the window
   cluster, pulse per peeled cluster

The engine takes the full bits of a vertex from its response: bits 20:16 of
``resp_word`` for the four spatial ports and up, and ``resp_down_full`` for
down. MERGE leaves both ends of a neighbour edge with the same bit, so the
engine needs nothing from the neighbouring tiles beyond the far visited
marks.

The engine peels one cluster at a time. It waits until the min tree has
settled, samples it in DEFECT mode, reads the sampled vertex and takes its
root. A vertex root becomes entry 0 of the BFS list. When the sampled vertex
is its own root, which is the usual case, its read already serves as the
root's read and the engine only sends a MARK. Otherwise the root ID is split
into layer and tile and the root is read with READ_MARK. A boundary root makes
entry 0 the virtual boundary, and the engine then appends one vertex per
BOUNDARY-mode sample, each read with READ_MARK for its first full boundary
port, until the tree is empty. The BFS then expands the list in order, and
the reverse pass walks it back down to entry 1. When a DEFECT sample finds
nothing, the engine sends the end beat, which carries no edge, and pulses
``done`` in the cycle after the end beat is taken.

The BOUNDARY-mode tree lists parity bits, which are clear at peel start, so
a boundary root first needs the contact pass. The engine raises
``contact_valid`` for ``start_layers`` consecutive cycles, starting in the
cycle after the response of the sampled vertex whose root is 0, with
``contact_layer`` counting 0, 1, 2 and
so on. Each beat has the array write every vertex of that layer with its
boundary contact (whether a boundary-role port is full) into its parity bit.
No access is issued during the pass, and the settling count restarts from
the last beat as it does after a mark. For a window of 6 layers with the
array's own depths (ACC_LATENCY 10, MIN_DEPTH 4) the beats take 6 cycles and
the first BOUNDARY sample follows the last beat by 16 cycles. The gather
marks every contact vertex, and the BFS lists the whole boundary cluster, so
a window has at most one boundary root and the parity bits never show in a
later DEFECT sample.

The tree is switched to BOUNDARY mode while the sampled vertex is read, and
back to DEFECT mode as soon as the root turns out to be a vertex. A vertex
root loses nothing, because its first mark restarts the settling count in
the same cycle, and a boundary root settles again after its contact pass.

During the BFS every appended vertex is marked at once, with READ_MARK when
a credit is free and the backlog is empty, and otherwise with MARK and a write
to the list RAM, from where a later READ picks it up. Responses return in
issue order, so entry ``k`` of the list sits in slot ``k % CREDITS`` while its
read is in flight. The expansion takes one candidate edge per cycle from the
head slot in the fixed edge order, and ``kuf_peel_neighbour`` gives the port
and the vertex across it. A candidate is appended when its far visited bit
is clear and it misses the CAM of the last ``ACC_LATENCY + 6 * CREDITS``
appended vertices. That depth covers every mark
a response can miss, which is one access round trip before its read plus at
most six appends for each read ahead of it. The head entry is then written to
the list RAM with its defect, and its credit is freed.

.. csv-table::
   :header: Parameter, Default, Meaning

   "MAX_DISTANCE, MAX_WINDOW", "17, 34", build size; the list holds ``TILES * LAYERS + 1`` entries
   ACC_LATENCY, 10, cycles from ``acc_valid`` to ``resp_valid``; must be exact and must include any register the window manager adds
   MIN_DEPTH, 4, min tree depth
   CREDITS, 4, reads in flight (a power of two)

The engine relies on two timing rules of the array. A mark issued in cycle
``c`` is seen in the far visited bits of every access issued from
``c + ACC_LATENCY`` on. A mark, a contact beat or a change of ``min_mode``
issued in cycle ``c`` is seen by the min tree outputs from ``c + ACC_LATENCY + MIN_DEPTH``
on. The engine samples the tree ``ACC_LATENCY + MIN_DEPTH + 2`` cycles after
its last mark, contact beat or mode change. The bound checker asserts that
margin, and also that the beats run from layer 0 to the top layer with no
gap and no access beside them, and that a BOUNDARY-mode sample comes only
after the window's contact pass.

A list entry is 31 bits wide at full size.

.. csv-table::
   :header: Field, Width, Meaning

   layer, LAYER_W, vertex layer
   tile, TILE_W, vertex tile
   port, 3, parent edge as seen from this vertex
   parent, 13, list index of the parent
   defect, 1, defect bit, toggled by the reverse pass

The reverse pass sits in its own module (``kuf_peel_reverse``), which also
holds the edge output register. It takes one cycle per entry and two more for an entry with a
defect and a parent other than entry 0 (the parent is written back with its
defect toggled, then the next entry is read). Entry 0 is never written by
the reverse pass, because the root's defect is not used.

With the array's own depths (ACC_LATENCY 10, MIN_DEPTH 4, the ``array``
build of ``make test-peel``) an empty window takes 20 cycles from ``start``
to ``done``, a window with one two-vertex cluster 49 cycles and a window with
one lone defect beside the boundary 82 cycles. ``make peel-budget`` peels
1,000 windows of distance 17 (34 layers, 17 committed, phenomenological noise
at p = 0.1%, grown by the reference model) and reports 281 cycles at the
median and 586 at the 99th percentile for that build, with 7.1 clusters per
window and a contact pass in 44% of them. Load and growth share the rest of
the 850-cycle decode budget.

Commit unit
-----------

``kuf_commit`` takes one window at a time from a two-entry descriptor FIFO.
While the peeling engine streams the window's edges, kept spatial edges are
folded into per-layer masks in a 34 x 289 ``kuf_ram_sp`` by read-modify-write,
so a kept spatial edge is accepted every second cycle and every other edge
every cycle. A 34-bit written flag per layer, cleared at window start, stands
in for clearing the RAM. The time edges that end on the first buffer layer
are collected as a 144-bit toggle mask in tile order. The end beat carries no
edge. It sends the write-back request and starts the readout, which reads the
commit layers in round order and offers one record per layer. The record's
mask stays on the RAM output while it waits, the frame and the observable
are updated in the cycle the output takes it, and the next layer is read in
that same cycle. The next window starts once the last record and the
write-back request have been taken, and after a correlated X window also
once the loader has read its marks (see below).

An edge is given as the vertex (layer, tile) and the port seen from it. A
down edge at layer ``l`` is the up edge of layer ``l - 1``. The data qubit of
spatial port ``p`` of tile ``t = 8r + m`` is array position
``(a, b) = (r - 1 + p[1], 2m + (r even) + p[0])``. The X basis keeps it as
physical ``(a, b)`` and the Z basis maps it to ``(b, d - 1 - a)``.

Frames are flops with a valid bit per stream and Pauli, so reset and a restart
only clear valid bits. Stream 0 keeps 289 bits per frame and streams 1 to 3
keep 81, because only stream 0 can run above distance 9. A window restarts
the frames when it is marked first of run and its first round differs from the
first round of the stream's last restart, so with basis "both" the X window of
a run restarts both frames and the Z window of the same run does not. The
restart takes effect with the first record of the window. The running
observable is kept as a bit and updated with the flip, which is the parity of
the kept spatial edges on the support counted while the edges arrive.

.. csv-table::
   :header: Signals, Width, Meaning

   "desc_valid, desc_ready", 1, descriptor handshake (ready while the FIFO has room)
   desc_stream, STREAM_W, stream
   desc_basis, BASIS_W, BASIS_X or BASIS_Z
   desc_first_seq, SEQ_W, sequence number of layer 0
   "desc_layers, desc_commit_layers", LAYER_W, layers of the window and of its commit region
   "desc_final, desc_first_of_run, desc_logical", 1, closed window, first window of a run, logical-flips output
   desc_last_basis, 1, "the window's last basis (Z with basis both), passed to every record as ``rec_last_basis``"
   desc_distance, DIST_W, distance
   desc_corr, 1, "correlated window: an X window keeps its mask rows for the mark reads after its fold"
   "edge_valid, edge_ready, edge_end", 1, edge handshake; an end beat closes the window and carries no edge
   "edge_layer, edge_tile, edge_port", "LAYER_W, TILE_W, 3", vertex and port of the edge
   "wb_valid, wb_ready, wb_stream, wb_slot, wb_basis, wb_large, wb_none, wb_toggle[TILES]", "1, 1, STREAM_W, 6, BASIS_W, 1, 1, 144", one write-back request per window; slot of round first + commit layers
   "rec_valid, rec_ready, rec_stream, rec_basis, rec_last_basis, rec_seq, rec_logical, rec_distance, rec_mask[DATA_BITS], rec_flip, rec_obs", , "one record per committed round and basis; mask in physical order r * d + c; ``rec_last_basis`` is the window's ``desc_last_basis``"
   "frame_rd_stream, frame_rd_pauli, frame_rd_word, frame_rd_data", "STREAM_W, 1, 4, 32", frame read (Pauli 0 X frame, 1 Z frame), data one cycle later, zero past the frame
   observables[2*STREAMS], 8, per stream: bit 0 X-basis observable, bit 1 Z-basis observable
   busy, 1, "a descriptor is queued, a window is in progress, or a record or write-back request waits"
   "mark_rd_valid, mark_rd_layer, mark_rd_last", "1, LAYER_W, 1", "a read of the X window's mask row ``mark_rd_layer`` (from the loader, no ready)"
   mark_rd_data, DATA_BITS, "the row read in the cycle before, physical order, zero when the X window wrote no bit in it (so every row at or above its commit layers reads zero)"
   marks_ready, 1, "fold report: high from the cycle after the last edge of a correlated X window is folded through the cycle of ``mark_rd_last``, low again from the cycle after it"

Marks and the RAM port. When the end beat of a window with ``desc_corr``
and basis X has been folded (the cycle in which the end beat leaves the edge
pipeline), the unit raises ``marks_ready`` in the next cycle and keeps the
window's mask rows and written flags until ``mark_rd_last``. The next window,
which is the Z window of the same rounds, does not start while
``marks_ready`` is high, so neither its fold nor its clear of the written
flags begins before the cycle after ``mark_rd_last``. The X window's records
are read out meanwhile.

A mark read takes the RAM port in the cycle it is given, and
``mark_rd_data`` holds the row in the next cycle, or zero when the X window
wrote no bit in that layer. Rows at or above the commit layers are never
written, so they read zero. The records give way to the marks. A record read
that falls in a mark-read cycle waits one cycle. A record already offered
whose row the mark read displaces from the RAM output is withdrawn
(``rec_valid`` low) in the next cycle, its row is read again in the first
cycle without a mark read, and it is offered again in the cycle after that
with the same fields. For example, a record held at the output in cycle
``t`` with a mark read in that cycle is withdrawn in ``t + 1``, where its
row is read again, and is offered again in ``t + 2``. No register copies the
record. Its other fields already sit in registers, and the mask comes back
with the second read. Records and marks share one zero gate on the RAM
output, driven by the written flag of the row read last.

The loader gives at most one mark read every two cycles, so a record waits
at most two cycles per mark read, and with ``m_axis_tready`` high a mark read
costs the output at most one cycle. Mark reads never wait on the commit unit
or the output, and the commit unit waits on the loader only for those
cycles, so no wait forms a loop and a held output holds the Z LOAD no more
than it holds any LOAD. The fold of an edge never meets a mark read, because
marks are read only between the X window's end beat and the start of the
next window. While ``desc_corr`` is low and no mark read comes, the mark
logic stays idle and the unit's timing does not change.

The commit checker asserts the following rules.

* A record is withdrawn only in the cycle after a mark read. It is offered
  again after the first cycle without a mark read and keeps its fields until
  it is taken.
* ``marks_ready`` is high exactly from the cycle after the fold of a
  correlated X window's end beat to the cycle of ``mark_rd_last``.
* Neither a RAM write nor a window start falls in that span.
* A mark read comes only while ``marks_ready`` is high, never meets a fold
  read or write and always takes the port, and a row at or above the commit
  layers reads zero.

``make test-commit`` runs correlated windows against a loader model that
reads every two cycles or at random gaps of two cycles or more, and it
compares every mark row with its own fold of the window's edges. Its
correlated phases hold the output at random and for long stretches, reset
the unit for one cycle in the middle of the mark reads, and, with
``m_axis_tready`` held high, check the one-cycle cost per mark read on every
window.

Correction output
-----------------

``kuf_output`` turns the offered record into AXI4-Stream beats, one beat per
cycle, and takes the record with its last beat. The commit unit offers the
next record in the following cycle, so the records of a window leave back to
back while ``m_axis_tready`` is high. A skid register behind the output
register takes the beat of a cycle in which the port is held, and the record
side stops only while the skid register is full. That keeps
``m_axis_tready`` out of the record handshake and out of the commit unit's
RAM read. A record withdrawn by a mark read (see "Commit unit") keeps the
beat count, so a mask record whose first beats have left goes on with its
next beat when it is offered again. ``m_axis_tvalid`` can then be low
between two beats of one packet, which AXI4-Stream allows. TID is the
stream, TUSER bit 0 the basis (0 X, 1 Z) and TUSER bit 1 the record kind
(0 mask, 1 logical). ``m_axis_tvalid`` is low while reset
is asserted. When the last beat of a record with ``rec_last_basis`` leaves
``m_axis``, the output pulses ``sent_valid`` with ``sent_stream`` and
``sent_seq`` in the next cycle, which tells the window manager that the
round's epoch is no longer carried by it.

.. csv-table::
   :header: Record, Beat, Bits, Content

   full mask, 0, 31:0, round sequence number
   full mask, 0, 36:32, distance
   full mask, "1 to ceil(d * d / 64)", 63:0, "mask bit k at beat 1 + k / 64, bit k % 64"
   logical, 0, 31:0, round sequence number
   logical, 0, 32, flip of the observable in this round
   logical, 0, 33, running observable after this round

TLAST is set on the last beat of each record and every other bit is zero. For
example a distance-9 mask record is three beats: the header and 81 mask bits
in two beats.

With ``m_axis_tready`` held high, ``make test-commit`` measures exactly one
cycle per beat over every window of its full-rate phases without
correlation, so a distance-17
window that commits 17 rounds leaves in 102 cycles (six per record) and a
logical window in one cycle per record. Between windows the output waits
for the commit unit, which takes the next window's edges before its first
record. The output checker asserts that a record offered while
``m_axis_tready`` is high gives a valid beat in the next cycle.

Register block
--------------

``kuf_csr`` takes the ``s_axil_`` port, holds the shadow set, the epoch table
and the counters, and drives ``irq``. Counters take pulses from the units
above (windows, clusters, growth steps, overflow drops, framing drops, rounds
with leakage flags) and the decode length with each window pulse.

.. csv-table::
   :header: Port group, Signals, Meaning

   format (to ingest), "fmt_distance, fmt_erasure, fmt_leak, fmt_streams, fmt_epoch", format fields and index of the newest epoch (``fmt_streams`` is the count minus one)
   pending set (to ingest), "pend_valid, pend_format, pend_distance, pend_erasure, pend_leak, pend_streams, epoch_free, epoch_next", "the set waiting for its epoch, and whether it changes a format field; ``epoch_free`` is high while some ``epoch_in_use`` bit is low, and ``epoch_next`` is the first free entry after ``fmt_epoch`` in ring order, ``fmt_epoch`` itself last"
   open (from ingest), "epoch_open, packet_start", "pulses in the cycle a first beat is taken; ``epoch_open`` opens the pending set in entry ``epoch_next``"
   epoch table, "epoch_sel, epoch_distance, epoch_window, epoch_basis, epoch_codecap, epoch_erasure, epoch_leak, epoch_logical, epoch_corr, epoch_weights[ALL_WEIGHTS_W]", "combinational read of one entry; weight of field ``f = 4 * basis + class`` at bits ``3f + 2 : 3f``"
   epoch use (from top), "epoch_in_use[EPOCHS]", "``ingest_epoch_use`` OR the window manager's ``epoch_in_use``"
   newest window (to window manager), "newest_window[LAYER_W]", window size of the newest epoch
   round timer, "round_period[AXIL_DATA_W]", "ROUND_PERIOD, with 0 given as 1"
   stagger, "stagger_k[4*LAYER_W]", shown in STAGGER
   status, busy, shown in STATUS.BUSY
   events, "drop_overflow, drop_framing, stat_window, stat_decode_cycles[AXIL_DATA_W], stat_grow_step, stat_cluster, leak_round", pulses (the decode length comes with ``stat_window``)
   frames, "observables[2*STREAMS], frame_rd_stream, frame_rd_pauli, frame_rd_word, frame_rd_data[AXIL_DATA_W]", frame read port driven from FRAME_SEL

``newest_window`` was added to the original port list for the window
manager's stagger counter. The epoch table holds four whole sets, each the
CONFIG fields and 24 bits of weights (3 per field of WEIGHTS), all at the
reset set after reset, with epoch 0 the newest. WEIGHTS is a plain staging
register beside them, and a CONFIG write takes its value into the set it
checks. CORR is kept in the set like BASIS and read out as ``epoch_corr``.
It is no format field, so a set that differs from the newest epoch in CORR
alone is refused with EPOCH_FULL while all four entries are in use, as a
basis change is.

LEAK is kept in the set like ERASURE and compared with it as a format field.
A set that turns LEAK on or off therefore makes ``pend_format`` high, waits
whole for the format switch and is never refused with EPOCH_FULL. LEAK adds
no refusal rule. ``fmt_leak``, ``pend_leak`` and ``epoch_leak`` read it from
the newest epoch, the pending set and entry ``epoch_sel``. For example, a
CONFIG write of 0x00822211 from reset reads back at once in CONFIG, while
ACTIVE and ``fmt_leak`` keep LEAK off until ingest opens the set at the
format switch.

The write address and the write data are each held in a one-entry register,
so ``s_axil_awready`` and ``s_axil_wready`` are low only while their own
register is full. The write takes effect at the end of the first cycle in
which both are held and no response is waiting, and ``s_axil_bvalid`` rises
in the next cycle. One read is in flight at a time. The read data are taken
from the registers in the cycle the read address is accepted, so a read
accepted in the cycle a write takes effect returns the old value.
``s_axil_rvalid`` rises in the next cycle. FRAME_DATA returns
``frame_rd_data`` of that cycle, which answers the selection of the cycle
before. Every ready and valid output and ``irq`` are gated low by ``rst_n``.

A valid CONFIG write equal to the newest epoch clears the pending set. Any
other valid write becomes the pending set, unless it has no format change
and all four entries are in use, in which case it is refused with EPOCH_FULL
and changes nothing. A packet whose first beat is taken in the cycle of the
write comes before it at the ports, so the entry it carries (the newest, or
``epoch_next`` when it opens a set) counts as in use for that write. For
example, with a round of epoch 0 still buffered on stream 0 and epochs 1 to 3
opened and drained by stream 1, the entry after the newest is entry 0, and
the next set without a format change is accepted and opens in entry 1.

Within one cycle we apply the events in this order: an epoch opening, then a
CONFIG write (checked against the epoch the opening makes newest), then STATUS
write-one-to-clear followed by the new flag events, and a counter clear
overrides the events of its cycle. A window pulse whose decode length is
above WORST_CYC stores it and the new WINDOWS count in WORST_WIN, and a tie
keeps the older window. Counters wrap at ``2^32``. LEAK_ROUNDS counts the
``leak_round`` pulses under the same rules, so a clear in the cycle of a
pulse leaves it at 0.

With LEAK never written and ``leak_round`` low, the block is cycle-exact with
its release 1.2 RTL. ``make prove-csr-release`` proves this with
SymbiYosys (``abc pdr``). It takes ``kuf_csr.v`` of commit 9714d64 from the
history, so it needs a clone with that commit, and compares every output of
the two copies in every cycle after a common reset, for any input sequence
in which no CONFIG write sets LEAK in a strobed byte. The new outputs must
stay low as well. The proof took 75 s on one core.

Wrappers
--------

``kuf_ram_sp`` is the only RAM: parameters ``DEPTH`` and ``WIDTH``, ports
``clk``, ``ce``, ``we``, ``addr``, ``wdata`` and ``rdata``. A read returns
the addressed word on ``rdata`` the cycle after ``ce`` with ``we`` low, and
``rdata`` holds until the next read. A write with ``ce`` and ``we`` high
leaves ``rdata`` unchanged. There is no write mask. Arrays over 4,096 bits map
to ASAP7 fakeram macros when ``KUF_ASAP7_MACROS`` is defined and to the
simulation model otherwise. ``addr`` is ``$clog2(DEPTH)`` bits wide.

.. csv-table::
   :header: Depth, Macro, Layout, Example

   up to 64, fakeram7_64x256, columns side by side, "34 x 289 (layer masks): two macros"
   65 to 256, fakeram7_256x256, columns side by side, "256 x 256 (syndrome buffer): one macro"
   above 256, fakeram7_2048x39, "banks selected by the upper address bits, columns side by side", "4,896 x 32 (BFS list): three banks"

The macros' Liberty files give ``rd_out`` a rising-edge arc from ``clk``
(218 ps), so a read returns its word in the cycle after ``ce``, as in the
model. The files say nothing about ``rd_out`` after a write or an idle cycle,
so the macro build keeps the word of the last read in a hold register and
selects the macro output only in the cycle after a read. ``rdata`` is
undefined until the first read.

``kuf_clock_gate`` is the only clock gate: ports ``clk``, ``enable``,
``test_enable`` and ``gclk``. The gated clock is high only in cycles whose
``enable`` was high before the rising edge.

Files and builds
----------------

RTL lives under ``rtl/<group>/`` with one module per file and a file list
``rtl/<name>.f`` per shipped build, paths relative to the repository root.
Bound checkers live in ``rtl/checkers/`` and are listed in
``rtl/checkers.f``. Each testbench owns ``dv/<name>/`` with a make fragment
``dv/<name>/unit.mk`` and builds only under ``build/<name>/``.

Top level
---------

``kuf_top`` has the ports and the ``MAX_DISTANCE`` and ``MAX_WINDOW``
parameters of the interface document, and one parameter of its own,
``LINK_SLICES``, passed to the tile array. Every unit above is instantiated
once and connected by the names on this page. These connections are made
at the top:

* The peeling engine takes ``start_layers`` and ``start_commit_layers`` from
  the array's ``cfg_layers`` and ``cfg_commit_layers``, which the window
  manager holds from LOAD to the end of PEEL.
* ``busy`` for the register block is high while any epoch is in use (a round
  is in ingest, buffered or not yet sent), the commit unit is busy, or
  ``m_axis_tvalid`` is high.
* The register block's ``epoch_in_use`` is ingest's ``ingest_epoch_use`` OR
  the window manager's ``epoch_in_use``.
* ``scan_en`` goes straight to the tile array and from there to the test
  enable of every tile's clock gates.
* The window manager's ``cfg_basis`` and ``cfg_weights`` reach the array on
  nets of the same names, which the harness's bound probe reads at every
  LOAD command.
* The mark reads (``mark_rd_valid``, ``mark_rd_layer``, ``mark_rd_last``),
  ``mark_rd_data``, ``marks_ready`` and ``desc_corr`` run straight between
  the window manager and the commit unit with no register on the way,
  because the loader expects a mark row exactly one cycle after its read.
  ``epoch_corr`` reaches the window manager beside the other epoch fields.
