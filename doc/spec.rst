Keelung-UF specification
========================

Keelung-UF decodes rotated surface-code syndromes with a distributed
union-find decoder on an array of 18 x 8 vertex tiles. The rules below fix
every tie-break, so the reference model and the RTL agree bit for bit.

Geometry
--------

Plaquette ``(i, j)``, ``0 <= i, j <= d``, of a distance-``d`` code is an X
stabilizer when ``i + j`` is even and ``1 <= j <= d - 1``. Its data qubits are
``(i-1, j-1)``, ``(i-1, j)``, ``(i, j-1)`` and ``(i, j)`` where they exist
(``0 <= a, b < d``). Tile ``t = 8r + m`` holds plaquette
``(r, 2m + 1 + (r even ? 1 : 0))``, so a code uses rows ``0..d`` and slots
``0..(d-3)/2``. Port roles and edge order are given in the unit interfaces
page, section "Conventions fixed here".

The Z graph is placed on the same tiles by ``(i, j) -> (d - j, i)``. Data
qubit ``(r, c)`` of the code is array data position ``(r, c)`` in the X basis
and ``(d - 1 - c, r)`` in the Z basis. Corrections are mapped back the same
way, so masks and frames are always in physical order ``r * d + c``.

Decoding the X graph finds Z errors and updates the Z frame. Decoding the Z
graph updates the X frame. The X-basis observable is the parity of the Z
frame over column 0 (qubits ``(r, 0)``). The Z-basis observable is the parity
of the X frame over row 0 (qubits ``(0, c)``).

Decode
------

A window of ``L`` layers is a 3D graph: layer ``l`` holds one vertex per
stabilizer with the detection events of round ``first + l``. Spatial edges
are data qubits, time edges join layer ``l`` and ``l + 1`` of one tile
(phenomenological mode only). The newest layer of a non-final window has an
up edge to the boundary. Layer 0 has no down edge.

LOAD sets ``root = own ID``, ``parity = defect``, ``erasure``, ``busy =
erasure`` and, for each erased spatial edge, the vertex's own half (for a
boundary edge also the boundary-half bit). Time edges are never erased.

Growth is a sequence of synchronous steps. MERGE computes connected
components over fully grown edges (an edge to the boundary is fully grown
when the vertex's own half and its boundary-half bit are set) and sets every
vertex's root to the minimum ID in its component, 0 if the component touches
the boundary. A cluster's parity is the XOR of its defects. If no cluster
with a non-zero root has odd parity, growth ends. Otherwise every vertex of
an odd cluster grows each existing edge with the state at the start of the
step: for edge ``(u, v)``, ``h_v' = h_v | odd_u & h_u | odd_v``, and for the
boundary edges ``e`` of ``v``, ``h_e' = h_e | odd_v`` and
``bhalf' = bhalf | OR_e (odd_v & h_e)``. The growth-step count is the number
of such steps.

Peeling
-------

Peeling walks the grown state. Repeat: take the unvisited vertex with a
defect in the commit region (layer below the commit count) that has the
smallest (layer, tile); stop when none is left. Read its root. If the root is
a vertex, the BFS list starts with it (marked visited). If the root is the
boundary, the list starts with the virtual boundary vertex, whose children
are every unvisited vertex with a fully grown boundary edge in increasing ID,
each with the first such edge in port order as its parent edge. Then each
listed vertex in turn examines its fully grown edges in the fixed edge order
and appends every unvisited neighbour, marking it visited, with that edge as
its parent edge. The reverse pass walks the list from the end to the second
entry: every vertex whose defect is set emits its parent edge and toggles
the defect of its parent. Defects are toggled in the list only.

Commit
------

An edge is kept when its lower endpoint (the lower layer, or either end of a
spatial edge) is in the commit region. A spatial edge in layer ``l`` flips
its data qubit in the mask of round ``first + l``. A time edge from the last
commit layer to the first buffer layer toggles the detection event of that
buffer round in the buffer. Other time edges and all edges wholly in the
buffer region, including the open time boundary, are discarded.

Per committed round and basis, in round order: the frame is XORed with the
mask, the flip is the parity of the mask over the observable's support and
the observable is the parity of the updated frame. The first commit of each
run (a window whose first round is the first round of a run) starts the
stream's frames and observables from zero. The previous run's values stay
readable until then.

Windows
-------

A stream's window starts at its commit pointer. With window size ``W`` it is
ready when ``W`` rounds are buffered from the pointer, and then commits the
older ``W/2`` layers. If a round marked end of run is buffered within ``W``
rounds of the pointer, the window ends there, is final (no open time
boundary) and commits every layer. The first window of a run is ``W - k``
layers and commits ``W/2 - k``, where ``k`` is the stagger of that run.

The stagger gives each stream its own due slot in a round count shared by
all streams. A round timer counts ``ROUND_PERIOD`` cycles per round (575 by
default) and wraps a phase counter ``g`` modulo ``W/2``. When the first round
of a run of stream ``s`` is buffered, ``k = (g - floor(s * W / 8)) mod (W/2)``
and it is shown in the STAGGER register until the next run of that stream
starts.

Ready windows are served round robin over streams, one stream's pending
window at a time. With basis "both" the X window is decoded, then the Z
window. A window's LOAD waits until the previous window of the same stream
and basis has written its buffer layer back. The rounds of the older half
are freed after the last basis has written back.

Input
-----

Detection events are the XOR of a round with the stream's previous accepted
raw round. The reference is zero after reset and after a final round, and
also after a dropped packet that carries the final mark. A dropped round
leaves the reference unchanged otherwise. Every accepted round takes the next
sequence number of its stream (from 0 after reset). A dropped final packet
marks the newest buffered round of the stream as end of run unless that round
already is one. A round is dropped for overflow when its stream has no free
slot, and dropped for framing when its length is wrong for the format or its
stream is not below the configured stream count.

Configuration
-------------

A set written to CONFIG is checked first and refused with BAD_CONFIG when the
distance is even or outside 3..17, the window is odd or outside 2..34, or
more than one stream is configured above distance 9. A valid set that changes
a format field (distance, erasure, streams) becomes the pending set and
replaces any earlier one. It takes effect at ingest, at the first packet
after every stream's last round was final, as a new epoch that holds the
whole set. A valid set that changes no format field updates the newest epoch
in place and cancels any pending set, so each stream picks it up at its next
window. Every window is decoded with the epoch of its first round.

Reset
-----

Reset clears control state, the counters, the sequence numbers and the valid
bits of the references, frames and observables, so they read as zero. The
configuration returns to distance 17, window 34, basis both,
phenomenological, erasure off, one stream, full-mask output. While reset is
asserted no ready output is high.
