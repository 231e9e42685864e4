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

Conventions fixed here
----------------------

Tile ``t`` sits at row ``r = t / 8`` and slot ``m = t % 8``, so ``t = 8r + m``.
Its plaquette is ``(i, j) = (r, 2m + 1 + (r even ? 1 : 0))``. Port 0 (NW) is
data qubit ``(i-1, j-1)``, port 1 (NE) is ``(i-1, j)``, port 2 (SW) is
``(i, j-1)`` and port 3 (SE) is ``(i, j)``, all in array data coordinates
(row, column), with array data position ``a * 17 + b`` for data qubit
``(a, b)``. Port ``p`` of one tile meets port ``3 - p`` of its neighbour.
Port 4 is the up (newer layer) time edge and port 5 the down time edge.

A spatial port is a neighbour port when its data qubit lies in the code
(``a, b < d``) and the other plaquette holding it is an X stabilizer of the
code, a boundary port when the data qubit lies in the code but the other
plaquette does not, and off otherwise. The up port is off in code-capacity
mode, boundary on the newest loaded layer of a non-final window, off on the
newest layer of a final window and a neighbour port below that. The down port
is off on layer 0 and in code-capacity mode, and a neighbour port otherwise.

Vertex ID is ``1 + 144 * layer + t``, and ID 0 is the boundary. Edges of one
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
  events at ``t``, rows 2 and 3 the erasure flags at ``17a + b`` (position
  ``n`` in row ``2 + n / 256``, bit ``n % 256``), physical coordinates.

Events are stored after the XOR with the previous round. Erasure flags are
stored raw and the loader rotates them for the Z basis.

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
   cmd_valid, in, 1, phase command pulse
   cmd_code, in, CMD_W, LOAD / MERGE / ODD / GROW / PEEL
   load_valid, in, 1, one layer on the load bus
   load_layer, in, LAYER_W, layer being loaded
   load_defect, in, TILES, detection events in tile order
   load_erasure, in, DATA_ROWS*DATA_COLS, erasure image of the basis in array data positions
   acc_valid, in, 1, access request
   acc_op, in, ACC_OP_W, READ / MARK / READ_MARK / TOGGLE_PAR
   acc_layer, in, LAYER_W, target layer
   acc_tile, in, TILE_W, target tile
   acc_resp_valid, out, 1, response to a READ or READ_MARK (fixed latency ACC_LATENCY)
   acc_resp_word, out, WORD_W, target vertex-layer word as read
   acc_resp_far_half, out, PORTS, far half of each edge (boundary ports: the boundary-half bit)
   acc_resp_far_visited, out, PORTS, busy bit of the far vertex of each edge (0 for boundary/off)
   acc_resp_role_edge, out, PORTS, edge exists (role is not off)
   acc_resp_role_boundary, out, PORTS, edge ends on the boundary
   min_mode, in, 1, DEFECT (unvisited commit-region defect) or BOUNDARY (unvisited vertex with a fully grown boundary edge)
   min_valid, out, 1, a candidate exists (registered tree; updated every cycle)
   min_layer, out, LAYER_W, smallest candidate layer
   min_tile, out, TILE_W, its tile (ties on layer go to the lower tile)
   token_valid, out, 1, pending parity token
   token_root, out, ID_W, root ID the token is sent to
   token_ready, in, 1, token accepted
   cpl_active, out, 1, completion tree root: any activity (tiles, links, tree nodes)
   cpl_odd, out, 1, completion tree root: an odd root exists

Exported localparams: ``CMD_DEPTH``, ``PIPE_DEPTH``, ``CPL_DEPTH``,
``ACC_LATENCY``, ``MIN_DEPTH``. Their full-size values are mirrored in the
header as ``KUF_*_DEPTH`` and the window manager takes them as parameters.

Tile
----

``kuf_tile`` has parameters ``ROW``, ``SLOT``, ``ROWS``, ``SLOTS`` and
``LAYERS``. It takes the broadcast signals above after the command tree
(``cfg_*``, ``cmd_*``, ``load_valid``, ``load_layer``, its own ``load_defect``
bit, ``load_erasure[3:0]`` for its four spatial ports, ``acc_*``) and the
``min_mode`` bit.

.. csv-table::
   :header: Port, Dir, Width, Meaning

   lo_req, out, 4, link out request per spatial port
   lo_data, out, 4*MSG_W, link out message per port
   lo_ack, in, 4, link out acknowledge
   li_req, in, 4, link in request per port
   li_data, in, 4*MSG_W, link in message
   li_ack, out, 4, link in acknowledge
   resp_valid, out, 1, this tile is the target of a READ/READ_MARK
   resp_word, out, WORD_W, target word (0 when not the target)
   resp_far_half, out, PORTS, contribution to far halves (only the bit of the port facing the target)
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

The response signals are registered and zero when the tile contributes
nothing, so the response tree is a plain OR. The time-edge entries of
``resp_far_half`` and ``resp_far_visited`` come from the target tile itself.

Link message: layer, kind (ROOT, GROW, ODD), root and the sender's half of
the edge. Four-phase handshake: the sender raises ``req`` with data stable,
the receiver raises ``ack`` when it has taken the message, the sender drops
``req``, the receiver drops ``ack``. ``kuf_tile_link`` joins one direction of
two ports through ``LINK_SLICES`` registered ``kuf_link_slice`` stages.
``kuf_boundary_cell`` terminates ports with no neighbour tile.

Window manager
--------------

``kuf_window_manager`` owns the array's command, load, configuration and
access ports, sequences the phases, delivers tokens, and passes the peeling
engine's accesses to the array during PEEL.

.. csv-table::
   :header: Port group, Signals, Meaning

   round notice (from ingest), "rnd_valid, rnd_stream, rnd_eor, rnd_epoch", a round is fully written into its slot (pulse)
   end mark (from ingest), "eor_mark_valid, eor_mark_stream", a dropped final packet: the newest buffered round of the stream becomes end of run unless it already is one or the stream holds no round of an open run
   release (to ingest), "rel_valid, rel_stream, rel_count", rounds freed after the last basis of a window has written back (pulse)
   buffer read, "br_valid, br_addr, br_ready, br_rdata_valid, br_rdata", loader reads (data one cycle after acceptance)
   write-back done (from buffer), "wb_done, wb_done_stream, wb_done_basis", the write-back of a window is complete
   epoch table (to/from csr), "epoch_sel, epoch_distance, epoch_window, epoch_basis, epoch_codecap, epoch_erasure, epoch_logical", combinational read of the epoch table
   epoch use (to csr), epoch_in_use[EPOCHS], epochs referenced by buffered rounds
   round timer, round_period (from csr), cycles per round for the stagger time base
   stagger (to csr), "stagger_k[4*LAYER_W]", k of each stream's current run
   peel control, "peel_start, peel_done", start the engine once the array has grown; done when its last edge is handed to commit
   peel access, "peel_acc_valid, peel_acc_op, peel_acc_layer, peel_acc_tile", passed to the array in PEEL
   descriptor (to commit), "desc_valid, desc_ready, desc_stream, desc_basis, desc_first_seq, desc_layers, desc_commit_layers, desc_final, desc_first_of_run, desc_distance, desc_logical", one per decoded window at peel start
   statistics (to csr), "stat_window, stat_decode_cycles, stat_grow_step", window done pulse with its load-to-last-correction cycles; pulse per GROW phase

Syndrome buffer
---------------

``kuf_syndrome_buffer`` wraps the RAM. Even cycles are ingest slots and odd
cycles loader slots; the write-back read-modify-write takes slots that their
owner leaves idle.

.. csv-table::
   :header: Signals, Meaning

   "bw_valid, bw_addr, bw_data, bw_ready", ingest row write
   "br_valid, br_addr, br_ready, br_rdata_valid, br_rdata", loader row read
   "wb_valid, wb_ready, wb_stream, wb_slot, wb_basis, wb_large, wb_none, wb_toggle[TILES]", one request per committed window; toggles in tile order for the basis section of the round in wb_slot; wb_none means no write is needed (final window or empty mask)
   "wb_done, wb_done_stream, wb_done_basis", write-back complete (pulse)

Ingest
------

``kuf_ingest`` takes the ``s_axis_`` port, the current framing format from
the register block (``fmt_distance``, ``fmt_erasure``, ``fmt_streams``,
``fmt_epoch``), the pending set (``pend_valid``, ``pend_distance``,
``pend_erasure``, ``pend_streams``) and ``epoch_free``. It pulses
``fmt_switch`` at the first packet after every stream's last round was final
when a set is pending and the next epoch is free, and frames that packet
with the pending format. It drives the buffer write port, the round notices,
the end marks, ``drop_overflow`` and ``drop_framing`` pulses, and takes the
release pulses.

Peeling engine
--------------

.. csv-table::
   :header: Signals, Meaning

   "start, start_layers, start_commit_layers, done", one window
   "acc_valid, acc_op, acc_layer, acc_tile", requests (through the window manager)
   "resp_valid, resp_word, resp_far_half, resp_far_visited, resp_role_edge, resp_role_boundary", responses from the array
   "min_mode, min_valid, min_layer, min_tile", min tree
   "edge_valid, edge_ready, edge_end, edge_layer, edge_tile, edge_port", corrections: the parent edge of a vertex (layer, tile, port as seen from that vertex); a beat with edge_end closes the window
   cluster, pulse per peeled cluster

Commit unit
-----------

``kuf_commit`` takes descriptors (a small FIFO), the edge stream, and drives
the write-back request, the record stream and the frame read port.

.. csv-table::
   :header: Signals, Meaning

   "rec_valid, rec_ready, rec_stream, rec_basis, rec_seq, rec_logical, rec_distance, rec_mask[DATA_BITS], rec_flip, rec_obs", one record per committed round and basis; mask in physical order r * d + c
   "frame_rd_stream, frame_rd_pauli, frame_rd_word, frame_rd_data", frame read, data one cycle later
   observables[2*STREAMS], per stream: bit 0 X-basis observable, bit 1 Z-basis observable

Register block
--------------

``kuf_csr`` takes the ``s_axil_`` port, holds the shadow set, the epoch table
and the counters, and drives ``irq``. Counters take pulses from the units
above (windows, clusters, growth steps, overflow drops, framing drops) and the
decode length with each window pulse.

Wrappers
--------

``kuf_ram_sp`` is the only RAM: parameters ``DEPTH`` and ``WIDTH``, ports
``clk``, ``ce``, ``we``, ``addr``, ``wdata`` and ``rdata``. A read returns
the addressed word on ``rdata`` the cycle after ``ce`` with ``we`` low, and
``rdata`` holds until the next read. A write with ``ce`` and ``we`` high
leaves ``rdata`` unchanged. There is no write mask. Arrays over 4,096 bits map
to ASAP7 fakeram macros when ``KUF_ASAP7_MACROS`` is defined and to the
simulation model otherwise.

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
