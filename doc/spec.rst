Keelung-UF specification
========================

Keelung-UF decodes rotated surface-code syndromes with a distributed
union-find decoder on an array of 18 x 8 vertex tiles. One array holds one
decoding graph at a time. A window of syndrome rounds is loaded, clusters
grow in integer steps over weighted edges and merge until every cluster is
even or touches a boundary, a single peeling engine turns the grown clusters
into corrections, and the older half of the window is committed to the
stream's Pauli frame.

The rules below fix every tie-break, so the reference model and the RTL agree
bit for bit. What the ports and registers show is in the interface document.
Names in capitals (``KUF_*``) are the shared definitions in
``rtl/include/kuf_defs.vh``.

Geometry
--------

Plaquette ``(i, j)``, ``0 <= i, j <= d``, of a distance-``d`` code is an X
stabilizer when ``i + j`` is even and ``1 <= j <= d - 1``, and a Z stabilizer
when ``i + j`` is odd and ``1 <= i <= d - 1``. Its data qubits are
``(i-1, j-1)``, ``(i-1, j)``, ``(i, j-1)`` and ``(i, j)`` where they exist
(``0 <= a, b < d``). Data qubit ``(r, c)`` has the physical index
``r * d + c``. The distance is odd, 3 to 17.

Tile ``t = 8r + m`` sits at row ``r`` and slot ``m`` and holds plaquette
``(r, 2m + 1 + (r even ? 1 : 0))``. A code of distance ``d`` uses rows
``0..d`` and slots ``0..(d-3)/2``, which are exactly its ``(d*d - 1)/2`` X
stabilizers. The other tiles idle. As an example, the X stabilizers of a
distance-3 code sit in tiles 0, 8, 16 and 24 at plaquettes (0, 2), (1, 1),
(2, 2) and (3, 1).

Each tile has six ports. The spatial ports name the data qubit shared with a
diagonal neighbour: port 0 (NW) is data qubit ``(i-1, j-1)``, port 1 (NE)
``(i-1, j)``, port 2 (SW) ``(i, j-1)`` and port 3 (SE) ``(i, j)``, in array
data coordinates, and port ``p`` of a tile meets port ``3 - p`` of its
neighbour. Port 4 is the up time edge (to the next newer layer) and port 5
the down time edge.

Every port has one of three roles for a given distance, the same in both
bases:

.. csv-table::
   :header: Port, Neighbour, Boundary, Off

   "0..3", "data qubit in the code and the diagonal plaquette is an X stabilizer of the code", "data qubit in the code and the diagonal plaquette is not", "data qubit outside the code"
   "4 (up)", "phenomenological mode, below the newest loaded layer", "phenomenological mode, newest layer of a non-final window", "code-capacity mode, or newest layer of a final window"
   "5 (down)", "phenomenological mode, layer 1 and above", never, "code-capacity mode, or layer 0"

For example tile 0 of a distance-3 code has NW and NE off, SW a neighbour
port (to tile 8) and SE a boundary port, because data qubit (0, 2) belongs to
no other X stabilizer. The X graph has its boundaries on the left and right
columns of the code.

The Z graph is placed on the same tiles by the rotation
``(i, j) -> (d - j, i)``, which maps every Z stabilizer onto an X-stabilizer
position of the same code. Physical data qubit ``(r, c)`` is array data
position ``(r, c)`` in the X basis and ``(d - 1 - c, r)`` in the Z basis, so
array position ``(a, b)`` of the Z graph is physical qubit
``(b, d - 1 - a)``. Array tile ``(r, m)`` holds the Z stabilizer at physical
plaquette ``(j, d - r)`` with ``j = 2m + 1 + (r even ? 1 : 0)``. At distance
3 tiles 0, 8, 16 and 24 then hold the Z stabilizers (2, 3), (1, 2), (2, 1)
and (1, 0). Corrections are mapped back the same way, so masks and frames are
always in physical order ``r * d + c``.

Decoding the X graph finds Z errors and updates the Z frame. Decoding the Z
graph finds X errors and updates the X frame.

Logical observables
-------------------

.. csv-table::
   :header: Observable, Frame, Support

   X basis, Z frame, "column 0, qubits ``(r, 0)`` for ``r = 0..d-1``"
   Z basis, X frame, "row 0, qubits ``(0, c)`` for ``c = 0..d-1``"

The observable of a basis is the parity of its frame over the support. The
flip of a committed round is the parity of that round's correction mask over
the same support.

Edge classes and weights
------------------------

Every edge has an integer weight from 1 to 7. An edge of a likely fault gets
a small weight, so it becomes full after fewer growth steps. Weights are set
per basis and edge class, eight in all, and travel with the rest of the
configuration (the interface document gives the register). The classes are:

.. csv-table::
   :header: Class, Number, Edges

   NWSE, 0, "neighbour edges between the stabilizers at physical plaquettes ``(i, j)`` and ``(i + 1, j + 1)``, along the north-west to south-east diagonal"
   NESW, 1, "neighbour edges between physical plaquettes ``(i, j + 1)`` and ``(i + 1, j)``, along the other diagonal"
   TIME, 2, "time edges, and the up edge of the newest layer of a non-final window to the open time boundary"
   BOUNDARY, 3, "every spatial edge to the boundary, whatever its direction"

A class is a physical orientation, so it means the same edges in both
bases. The X graph lies on the array in its physical frame, where ports NW
and SE carry class NWSE and ports NE and SW class NESW. The rotation of the
Z graph turns one diagonal into the other, so in a Z window ports NW and SE
carry class NESW and ports NE and SW class NWSE, and the array hands the
tiles the two diagonal weights swapped.

As an example, port SE of tile 8 at distance 3 joins array plaquettes
(1, 1) and (2, 2). In the Z graph these are the Z stabilizers at physical
plaquettes (1, 2) and (2, 1), on a north-east to south-west diagonal. With Z
weights 1 for NWSE and 5 for NESW that edge weighs 5, and every Z window's
tiles see 5 on ports NW and SE and 1 on ports NE and SW.

Vertices and the vertex-layer word
----------------------------------

A window of ``L`` layers (``1 <= L <= 34``) holds one vertex per tile and
layer. Layer 0 is the oldest round of the window. Vertex IDs are layer-major,
``ID = 1 + 144 * layer + t``, and ID 0 is the boundary, a single virtual
vertex that stands for both code boundaries and the open time boundary. IDs
fit in ``KUF_ID_W`` (13) bits.

Every vertex-layer is one 24-bit word:

.. csv-table::
   :header: Bits, Field, Meaning

   12:0, root, "root ID of the vertex's cluster, only ever decreases during a decode"
   15:13, growth, "``g``, the number of GROW phases in which the vertex was odd, saturating at 7"
   20:16, full, "edge full, port ``p`` at bit ``16 + p`` for the spatial ports 0 to 3 and the up port 4"
   21, defect, "detection event, toggled only by the peeling engine's own list"
   22, parity, "at a root the cluster parity, elsewhere the odd flag of the cluster, and in PEEL after the contact pass whether a boundary edge of the vertex is full"
   23, busy, "work pending in the current phase, the visited mark in PEEL"

The up bit stands for the time edge to the next newer layer, or for the open
time boundary on the newest layer of a non-final window. The down edge of
layer ``l`` has no bit of its own and is the up bit of layer ``l - 1``. A
neighbour edge keeps a full bit at both ends, and a boundary edge one at its
vertex. Off ports have no edge, and their full bits stay 0.

An edge of weight ``w`` is full when it is erased, or when the growth of its
ends reaches the weight:

* an edge between vertex-layers ``u`` and ``v`` (a neighbour or time edge)
  when ``g(u) + g(v) >= w``,
* a boundary edge of ``v`` (a spatial boundary edge or the open time
  boundary) when ``g(v) >= w``, because the boundary never grows.

An erased edge is full whatever its weight. Spatial edges are erased by
erasure flags and data-qubit leakage flags, and time edges only by
measure-qubit leakage flags (see "Leakage flags").
A vertex always grows all its edges together, so ``g`` is its share of every
one of them. Stopping ``g`` at 7 loses nothing, because no weight is above 7
and every edge of a vertex with ``g = 7`` is therefore full already.

With every weight 2 the decoder is the unweighted decoder of release 1.0,
with the same corrections, records and counters. An edge of weight 2 is full
after one growth at each end or two at one end, which is exactly when
release 1.0 had set both of its halves.

Edges of a vertex are examined in the fixed edge order, which is increasing
neighbour ID and then increasing port index: the boundary ports in port
index order (the up port last among them), then the down port, then the
neighbour ports 0, 1, 2 and 3, then the up port. Off ports have no edge.

Decode
------

Layer ``l`` of a window holds the detection events of round ``first + l``.
Time edges join layer ``l`` and ``l + 1`` of one tile in phenomenological
mode only. In code-capacity mode there are no time edges and every layer is
an independent 2D graph. The newest layer of a non-final window has its up
edge to the boundary. Layer 0 has no down edge, because its events were
already corrected by the previous commit.

A decode is a fixed sequence of phases: LOAD, then MERGE, and GROW followed
by MERGE for as long as the MERGE leaves an odd cluster, then PEEL. Each
phase is defined below as one order-independent step, and the RTL may reach
the result in any order of messages.

PEEL must be issued between the last growth phase of one window and the LOAD
of the next, even when nothing is left to peel. PEEL returns the tiles to
idle before the next window's ``cfg_layers`` arrives, which comes with the
LOAD or ahead of it. A tile still in MERGE at that moment would scan the
layers that the deeper window newly takes in, whose words (busy bits
included) an older window or power-up left there, and report tokens for
their stale roots in the next MERGE. No command writes a busy bit, so the
visited marks of an older, deeper window stay in those layers until a LOAD
overwrites them. The window manager always issues PEEL first, and the array
checker asserts the order.

LOAD
~~~~

For every vertex, LOAD sets ``root`` to the vertex's own ID, ``g`` to 0,
``parity`` and ``defect`` to the detection event, the full bit of every
erased spatial edge, boundary edges included, and the up bit when the up
edge is erased by a measure-qubit leakage flag (see "Leakage flags"). An
erased neighbour edge is set from both ends, so it is full after LOAD
whatever its weight. ``busy`` is set when any edge of the vertex is erased,
and every other bit is cleared. The erasure flags of layer ``l``
come from round ``first + l``. In the Z basis they are rotated like the data
qubits.

MERGE
~~~~~

MERGE joins clusters across full edges and on the way finds the edges that
the last GROW made full. After MERGE every full bit equals the edge rule for
the current growth counts, so both ends of a neighbour edge agree. Every vertex's root is
the smallest ID of its connected component over full edges, and 0 when the
component holds a full boundary edge. The parity bit of every root with a
non-zero ID is the XOR of the defects of its cluster, every other parity bit
is 0, and every busy bit is 0.

The tiles reach this by local minimum propagation. A busy vertex sends its
root and ``g`` on every neighbour port and pushes them to its time
neighbours. The receiver works out the edge rule from its own ``g``, the
sender's ``g`` and the weight of the edge. When the rule holds while its full
bit is still clear, the edge has just become full, and the receiver sets the
bit and becomes busy, so that it answers and the sender sets its own bit from
the same sum. A time edge keeps its one bit in the lower layer, so an upper
layer that finds the edge newly full becomes busy, and its push down makes
the lower layer set the bit. Roots are compared only across full edges. A
receiver adopts a smaller root and becomes busy, and one whose own root is
smaller becomes busy to answer. No ``g`` changes during MERGE, so both ends
of an edge reach the same answer in any order of messages.

A vertex that adopts a smaller root while holding parity 1 keeps the bit as
a pending token. Tokens are reported with the vertex's current root, the
window manager toggles the parity of that root through the access bus, and a
toggle that lands on a
vertex that has lost its root role in the meantime becomes a pending token
again. Tokens for root 0 are dropped. Roots only decrease, so every token
chain ends.

GROW
~~~~

A cluster is odd when its root ID is not 0 and its parity is 1. When the
MERGE before it leaves no odd cluster, growth ends and the decode moves to
PEEL. Otherwise GROW finds every vertex of an odd cluster, since the odd
flag spreads over full edges only, and grows each of them once, from the
state at the start of the step. With ``odd_v`` set for the vertices of odd
clusters and ``w`` the weight of each boundary edge of ``v``:

* ``g_v' = min(g_v + odd_v, 7)``,
* the full bit of a boundary edge of ``v`` is set when ``g_v' >= w``,
* ``busy_v' = odd_v``,
* ``parity_v'`` is 1 only at the roots of odd clusters.

No other full bit changes in GROW. A neighbour or time edge that the new
growth counts make full is found by the MERGE that follows, which starts
from the vertices that grew. The growth-step count of a window is the number
of GROW phases.

The tiles spread the odd flag and grow in the same pass. A vertex takes the
flag only while its parity and busy bits are both clear, and it grows and
sets busy in the scan that forwards the flag, so it grows exactly once. No
full bit of a neighbour or time edge changes in GROW, so the flag reaches the
same vertices in any order of scans and messages.

As an example, take a code-capacity X window with weights 5 on both
diagonals and 7 on the boundary, and two defects joined by one diagonal
edge. Both defects grow to ``g`` = 1, 2 and 3 in the first three steps. The
sum 6 then reaches the weight 5, while no other edge of either defect is
full, so MERGE joins them into one even cluster and growth ends after three
steps. An isolated pair one edge apart needs ``ceil(w / 2)`` steps, one with
every weight 2.

Weights decide only when an edge becomes full. Roots, the edge order,
peeling and commit keep every tie-break of the unweighted decoder.

Completion
----------

A phase ends when the completion tree has reported no activity for
``CPL_DEPTH`` consecutive cycles, and for at least two. The quiet count starts
``CMD_DEPTH + PIPE_DEPTH + CPL_DEPTH`` cycles after the
command was issued, so quiet left over from the previous phase is never
counted. The odd flag needs the second quiet cycle when the trees are one
level deep (the 4 x 1 array of a distance-3 build), because a tile first
samples it on the second cycle of a phase and it reaches the root
``CMD_DEPTH + CPL_DEPTH + 3`` cycles after the command. Activity covers
every tile (work list, scans, pipeline, link ports, pending token reports),
every token-tree node, and every parity toggle that has been issued but has
not yet passed the target tile's pipeline. The retiming slices of the tile
links only add latency and never change a result.

Completion bound
~~~~~~~~~~~~~~~~

Once the inputs of the array rest (no command, load beat or access, and every
token taken in the cycle it is offered), the completion root falls within a
bound that depends on the phase the last command set. We count cycles of rest
from 0 in the cycle after the last input, and from the bound on the root is
low.

The figures below were proved or argued on the 3 x 3 x 4 array with the
weighted tile, every class weight a free input from 1 to 7 held from one LOAD
to the next.

.. csv-table::
   :header: Last command, No slices, One slice per link, Basis

   "LOAD, PEEL", 7, 7, "proved on the whole array"
   GROW, "2,137", "5,737", "tile measures proved on the whole array, their sum by hand"
   MERGE, none, none, "argument below, simulation only"

The proofs (``make formal-completion``) read the whole array with its
command, completion and token trees and its links, at any legal distance and
depth, from any state that the window manager's rules reach. They rest on
lemmas that hold in every such state: a command reaches tiles with no
message, scan or token in flight and no work left, every message in flight
and every job in stage 1 carries the kind of the current phase, a scan in
stage 1 finds every output of its tile free, and tokens exist only in MERGE.

After LOAD and PEEL no tile scans, so only the jobs of the last inputs drain,
the contact beats of the peeling engine included.
The job of the last input reaches the tiles ``CMD_DEPTH`` cycles later and
passes the tile pipeline, and the root is low from cycle 7 of rest. A witness
shows the root still high in cycle 6.

In GROW each tile keeps a measure of the work it still holds. Every vertex
that is not yet busy weighs 12 (32 with one slice), and 12 (32) more while
its parity is also clear, since it may still receive the odd flag and then
has its own scan ahead of it. To that
come the messages the tile has in flight, counted down through their
handshake states, its time pushes and the scan it has picked or holds in
stage 1. A message that a neighbour has taken stays with its sender until the
handshake closes, so nothing a neighbour does raises a tile's measure. The
proofs show that at rest no tile measure rises, that each stays within its
maximum ``M`` (118, or 318 with one slice), that some tile measure falls at
least every second cycle until the array is still (no message, job, token or
work left), that a still array stays still, and that the root is low 5
cycles later. From cycle 4 of rest on, every second cycle lowers the sum of
the nine measures, so the bound is ``4 + 2 (9 M + 2) + 5``. This sum is the
one step taken by hand. The solvers did not get through additions over the
nine tiles, not even the bare fact that a sum of smaller terms is smaller, so
no proved property adds the measures. The simulation twin asserts the bound
itself.

For MERGE no bound is proved. A vertex that receives a larger root over a
full edge turns busy to answer it with no root falling, so a measure has to
charge the answer to a later root decrease. With roots up to 36, every such
measure we could find for release 1.0 gave a bound at least as loose as the
argument below, so MERGE keeps the argued bound

``B = (2P + 2)(Q + D) + D + C``

where ``P`` is the longest path through the vertices in hops, ``Q`` the time
a tile needs to finish its own work once nothing arrives, ``D`` the longest
wait for the token tree and ``C`` the depth of the completion tree. With
``L`` layers, ``s`` retiming slices per link and the tree shape of the array:

.. csv-table::
   :header: Term, Rule

   ``P``, "``TILES * L - 1``"
   ``A``, "while the inputs rest, a tile acknowledges a request within ``A`` cycles (``formal-tile_ack``)"
   ``S``, "while nothing arrives, an active tile takes its next scan within ``S`` cycles (``formal-tile_progress``)"
   ``Q``, "``3 L^2 S``"
   ``D``, "``LEVELS + 2 * NODES``"
   ``C``, "``CPL_DEPTH`` (``LEVELS``)"
   ``B``, "``(2P + 2)(Q + D) + D + C``"

``P`` is 35 on the 3 x 3 x 4 array and 4,895 on the full 18 x 8 x 34 array,
``D`` 10 and 102, and ``C`` 2 and 4. ``A`` and ``S``, and with them ``Q``
and ``B``, wait for the proofs on the weighted tile.

We count hops as follows. In MERGE the smallest ID of a component sits on
its own vertex from the start. The first message of the phase reaches that
vertex after at most ``P`` hops, the vertex answers every larger root it
receives, and its ID then reaches every other vertex after at most ``P``
more hops. A root crosses an edge that has just become full in the hop that
finds it full, so the new edges add no hop. Two further hops carry the last
messages with a larger root, or the answers that set the full bit at the
second end of a new edge, and their answers. A hop costs at most ``Q + D``.
While nothing arrives, a tile makes at most ``3 L^2`` scans, because each of
its ``L`` vertices scans once for its own work, once for every smaller root
it adopts from the other layers (at most ``L - 1``), once for every larger
root it answers (at most ``L - 1`` from each time neighbour), and once for
each of its two time edges that it finds newly full. Each scan starts within
``S`` cycles, and ``S`` holds the acknowledge of the neighbour (``A``), the
extra latency of the slices in both directions and the pipeline. A token
report can wait ``D`` cycles for a free token-tree node. After the last tile
is quiet the token tree empties within ``D`` cycles and the completion tree
within ``C``. ``A`` and ``S`` at ``s = 0`` are proved on one tile at any
position, and the hop and scan counts are this argument.

Links with more than one slice are covered by none of the proofs, and the
full-size array by the argument only. On release 1.0 the bounds were far
above what decodes took: the longest activity after the last input seen in
random decodes on 3 x 3 x 4 was 73 cycles without slices and 100 with three
(``make formal-sim``).

Peeling
-------

Peeling walks the grown state cluster by cluster. The commit region is the
layers below the window's commit count ``C``.

1. Take the unvisited vertex with a defect in the commit region that has the
   smallest ID. Stop when there is none.
2. Read its root. If the root is a vertex, the BFS list starts with that
   vertex, marked visited. If the root is the boundary, the list starts with
   the virtual boundary vertex, whose children are every unvisited vertex
   with a full boundary edge, in increasing ID, each with the first
   such edge in port order as its parent edge.
3. Each listed vertex in turn examines its full edges in the fixed
   edge order and appends every unvisited neighbour, marking it visited, with
   that edge as the neighbour's parent edge.
4. The reverse pass walks the list from the end to the second entry. Every
   vertex whose defect is set emits its parent edge and toggles the defect of
   its parent. Defects are toggled in the list only, never in the array.

Because the boundary is one vertex, every vertex that reaches the boundary
belongs to one cluster, and it is peeled in one pass. Clusters with no defect
in the commit region are never peeled. An edge is emitted as (layer, tile,
port) as seen from the child vertex. One peeled cluster counts once in the
cluster counter.

Commit
------

An edge is kept when its lower endpoint is in the commit region. For a
spatial edge in layer ``l`` that is either end, for a time edge between
layers ``l`` and ``l + 1`` it is layer ``l``.

* A kept spatial edge in layer ``l`` flips its data qubit in the mask of
  round ``first + l``, mapped to physical order through the basis rotation.
* A kept time edge from layer ``C - 1`` to layer ``C`` toggles the detection
  event of round ``first + C`` in the syndrome buffer, for the basis of the
  window. The next window of that stream and basis loads the toggled event.
* Every other edge is discarded, which covers time edges inside the commit
  region, all edges in the buffer region and the open time boundary.

For every committed round and basis, in round order, the frame that the basis
updates is XORed with the mask, the flip is the parity of the mask over the
observable's support, and the observable is the parity of the updated frame
over the support. One record per committed round and basis goes to the
output, in full-mask or logical form.

The first commit of each run restarts both frames and both observables of
the stream from zero, once, before the first record of the run (with basis
"both", before the X window's first record, so the Z window of the same
rounds does not clear them again). The previous run's values stay readable
until then.

The committed corrections of every window match its committed detection
events. For every vertex in the commit region, the number of kept edges that
end on it (crossing time edges included) is odd exactly when its loaded
detection event is set.

Correlated decoding
-------------------

With the correlation field of the set on (it requires basis "both"), the Z
decode of each window uses the X decode of the same window. A Y error flips
a data qubit's edge in both graphs. Under depolarizing noise (X, Y and Z
each with probability ``p/3``) a qubit whose Z-type flip the X decode found
carries an X-type flip with probability ``q = 1/2``, and an edge of that
probability has the weight ``log((1 - q) / q) = 0``. The Z decode therefore
treats such qubits as erased.

* The marks of a window are the data qubits whose mask bit its X records set,
  that is the kept spatial edges of the X decode in the commit layers,
  boundary edges included, each in the layer of its edge. Time edges give no
  mark, and the buffer region gives none (its rounds are marked when a later
  window commits them).
* Boundary pairs widen the marks. The X plaquettes ``(i, 1)`` with ``i`` odd,
  ``1 <= i <= d - 2``, each hold the two left boundary qubits ``(i - 1, 0)``
  and ``(i, 0)``, and the X plaquettes ``(i, d - 1)`` with ``i`` even,
  ``2 <= i <= d - 1``, the two right boundary qubits ``(i - 1, d - 1)`` and
  ``(i, d - 1)``. A mark on either qubit of a pair marks both. The corner
  qubits ``(d - 1, 0)`` and ``(0, d - 1)`` belong to no pair. At distance 3
  the pairs are {(0, 0), (1, 0)} and {(1, 2), (2, 2)}.
* In the Z decode, the erasure image of layer ``l`` is the OR of the round's
  erasure flags (when erasure is on) and the widened marks of layer ``l``,
  placed through the Z basis rotation like the flags. A marked edge starts
  full at LOAD whatever its class weight, exactly as an erased edge.
* The rule runs one way: the X decode never sees marks, and nothing else of
  the Z decode changes. Records, frames and observables are formed as
  without correlation.

Marks are the decoder's chosen representative, not the physical error. The
two boundary qubits of a pair differ by a weight-2 Z stabilizer, so the X
decode picks one of them by port order, and the widening keeps a Y error on
the other from being handed to the Z graph on the wrong qubit. The rule
suits depolarizing-like noise, where Y errors are about as likely as Z
errors. Where Y errors are rare (independent X and Z flips), a mark is no
evidence of an X flip, and its weight-0 edge costs accuracy, so correlation
is left off for such noise.

A Y error at distance 3
~~~~~~~~~~~~~~~~~~~~~~~

Take distance 3 with every weight 2, one Y error on data qubit (1, 0) in a
round of the commit region and no other error. The outcome is the same in
both noise models. The X stabilizers (0, 2), (1, 1), (2, 2) and (3, 1) sit
in tiles 0, 8, 16 and 24, and the rotation places the Z stabilizers
(2, 3), (1, 2), (2, 1) and (1, 0) in the same tiles (see Geometry). Qubit
(1, 0) belongs to the X stabilizer (1, 1) and to the Z stabilizers (1, 0)
and (2, 1).

The Z part of the error fires only the X stabilizer (1, 1) in tile 8 (X bit
1 of the packet), the one X plaquette that holds both (0, 0) and (1, 0). Both
qubits are boundary edges of tile 8, (0, 0) on port NW and (1, 0) on port
SW. They have the same class, so they become full together in the second
GROW and the cluster's root is the boundary. The peeling engine gives tile 8
its first full boundary edge in port order as the parent edge, which is NW,
and the X record of the round flips (0, 0). That is a good Z correction,
because Z on (0, 0) and (1, 0) together is the Z stabilizer (1, 0).

The mark on (0, 0) is widened to the pair {(0, 0), (1, 0)}. The X part of
the error fires the Z stabilizers (1, 0) and (2, 1), in tiles 24 and 16 (Z
bits 3 and 2). In the Z graph, (0, 0) is the boundary edge on port NW of
tile 24 (array position (2, 0)), and (1, 0) is the edge between port NE of
tile 24 and port SW of tile 16 (array position (2, 1)). Both edges start
full at LOAD. The first MERGE leaves one cluster that holds both defects
and a full boundary edge, so its root is 0, no cluster is odd, and PEEL
follows without a growth step. The engine starts at tile 16, the defect
with the smaller ID. The only child of the boundary is tile 24, the one
vertex with a full boundary edge, and tile 24 lists tile 16 across the edge
of (1, 0). The reverse pass emits the parent edge of tile 16 (port SW) and
clears the defect of tile 24, so the Z record flips (1, 0) and the X part of
the error is corrected exactly.

Without the widening only (0, 0) would be erased. Tile 24 then shares a
cluster with the boundary from LOAD on, and tile 16 is odd on its own. It
grows twice, after which its boundary edges to the bottom row ((2, 1) on
port NE and (2, 0) on port SE) and its neighbour edges are full. The peel
emits (2, 1) for tile 16 and (0, 0) for tile 24. X flips on (0, 0), (1, 0)
and (2, 1) join the top row to the bottom, a logical X, so the Z-basis
observable is wrong. With correlation off, tiles 16 and 24 each grow once,
the edge of (1, 0) between them fills, and the pair is corrected on (1, 0).

.. csv-table::
   :header: Z decode, Erased edges of the layer, Growth steps, Z record flips, Logical X error

   "widened marks (the rule)", "(0, 0), (1, 0)", 0, "(1, 0)", no
   "mark on (0, 0) only", "(0, 0)", 2, "(0, 0), (2, 1)", yes
   "correlation off", none, 1, "(1, 0)", no

Leakage flags
-------------

With the LEAK field of the set on, every round carries leakage flags from
the readout chain, one per data qubit and one per measure qubit (the packet
layout is in the interface document). A qubit that leaks stops taking part
in the checks and comes back in a random state, so the errors it causes are
likely but their place in time is known. The decoder treats each flag as an
erasure of the edges that the leaked qubit can corrupt.

* A data-qubit flag in round ``r`` erases that qubit's spatial edge in round
  ``r`` and in the stream's next accepted round, in both bases. The qubit is
  random while it is leaked and again when it returns after round ``r``.
* A measure-qubit flag in round ``r`` makes that stabilizer's outcome random.
  A wrong outcome flips the detection events of rounds ``r`` and ``r + 1``,
  so the flag erases the time edge between those two layers of its vertex
  (the up edge of the layer of round ``r``), in the stabilizer's own basis
  only. On the newest layer of a non-final window that edge is the open time
  boundary, and the flag erases it like any other edge. The flag has no
  effect on the newest layer of a final window, which has no up edge, or in
  code-capacity mode, which has no time edges.

An erased time edge is full at LOAD whatever the time class weight, and the
vertex below it starts busy, exactly as for an erased spatial edge. Nothing
else of the decode changes.

The look-ahead of a data-qubit flag is settled when the round is taken in,
so a window's decode depends only on the packets. Each stream holds the
data-qubit flags of its last accepted round beside its previous-round
reference and under the same rules: they read as zero before the first round
of a run, after a final round, after a dropped packet with the final mark and
after reset, and a dropped round leaves them unchanged. The erasure flags
stored for a round are the OR of its erasure flags (with erasure on), its
data-qubit flags and the held flags of the stream's previous accepted round.
With LEAK on and erasure off the stored flags hold the leakage terms alone.
A round dropped for overflow loses its flags together with its events, so
the next accepted round takes only the flags held from the round before the
dropped one. The measure-qubit flags apply to their own round only.

The decoder does not infer the effect of a leaked measure qubit on its data
qubits through its gates. Software that wants those edges erased sets the
data-qubit flags itself. The last round of a run is taken as a perfect
measurement, which is why a measure-qubit flag there is ignored.

A leaked qubit at distance 3
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Take distance 3 with every weight 2, ``W = 4``, LEAK on and a run of four
rounds (0 to 3, round 3 final), which the stream decodes as one final window
of four layers that commits them all. In round 1 data qubit (1, 1) leaks and
comes back with a Z error, and the measure qubit of the X stabilizer (2, 2)
leaks and reports a wrong outcome. Both carry a flag in round 1 (data flag
4 and X measure flag 2 of the packet), and there is no other error.

Qubit (1, 1) belongs to the X stabilizers (1, 1) and (2, 2) in tiles 8 and
16. Its Z error fires both from round 1 on, and the wrong outcome of (2, 2)
hides its own change until round 2, so the X window has two events: tile 8
in layer 1 and tile 16 in layer 2. The Z window has none. The flags erase
the following edges:

.. csv-table::
   :header: Flag, Basis, Layers, Erased edge

   "data qubit (1, 1)", X, "1, 2", "tile 8 port SE to tile 16 port NW"
   "data qubit (1, 1)", Z, "1, 2", "tile 8 port SE to tile 16 port NW (array position (1, 1), between the Z stabilizers (1, 2) and (2, 1))"
   "X measure qubit (2, 2)", X, 1, "up edge of tile 16, to layer 2"

The data flag erases layer 2 as well because the stream holds the flags of
round 1 for its next accepted round. At LOAD the erased edges join tile 8 of
layer 1, tile 16 of layers 1 and 2 and tile 8 of layer 2 into one cluster
with both events, so the first MERGE finds it even and PEEL follows with no
growth step. The engine starts at tile 8 of layer 1, the root, lists tile 16
of layer 1 over the edge of (1, 1), tile 16 of layer 2 over the erased time
edge and then tile 8 of layer 2. The reverse pass emits the down edge of
tile 16 in layer 2, which is the measurement error and lies inside the
commit region, and then port NW of tile 16 in layer 1. The X record of
round 1 flips (1, 1), which corrects the Z error exactly. In the Z window
the erased edges join tiles that hold no event, so nothing is peeled.

With LEAK off the same errors give the same two events, each one edge from
its nearest boundary (tile 8 from the left, tile 16 from the right) and two
edges from the other event. Both grow twice, when their boundary edges
become full, and the peel hands each event its own boundary edge. The X
records flip (0, 0) in round 1 and (1, 2) in round 2, and with the error on
(1, 1) the three Z flips join the left boundary to the right, a logical Z.

.. csv-table::
   :header: X decode, Erased edges, Growth steps, X record flips, Logical Z error

   "LEAK on (the rule)", "(1, 1) in layers 1 and 2, up edge of tile 16 in layer 1", 0, "round 1: (1, 1)", no
   "LEAK off", none, 2, "round 1: (0, 0), round 2: (1, 2)", yes

The flag of the measure qubit erases no edge of the four data qubits it
touches, because the decoder does not infer gate errors from a leaked
measure qubit. Had it disturbed one of them, only a data-qubit flag set by
software would erase that edge.

Windows
-------

A stream's window starts at its commit pointer, the oldest round not yet
committed. The window size ``W`` is even, 2 to 34, and ``2d`` is the usual
choice. The longest window is ``W`` layers. It is ready when that many rounds
are buffered from the pointer, is not final, and commits the older ``W/2``
layers. The newer half is the buffer region, which is decoded again as part
of the next window.

If a round marked end of run is buffered within the longest window, the
window ends at the first such round, is final (no open time boundary) and
commits every layer. A window never spans two runs.

The first window of a run is shortened by the stagger ``k`` of that run: it
is at most ``W - k`` layers long and commits ``W/2 - k`` (or all of its
layers when it is final). After that every stream commits ``W/2`` rounds per
window and keeps its own due slot.

A window's extent and finality are fixed when it becomes ready, and a later
end mark (see Input) never changes a ready window. Its mode (window size,
basis, noise model, output format, distance, erasure, edge weights) is the
epoch of its first round (see Configuration). An epoch never changes while a
round carries it, so the mode does not depend on when the window becomes
ready.

A window becomes ready only when the one before it has committed, which
depends on decode time and output backpressure. The only input whose effect
follows that moment is the end mark of a dropped final packet: it ends the
next window that is formed after it arrives.

As an example with ``W = 6``, ``k = 0`` and a run of rounds 0 to 10 with
round 10 final, the windows are rounds 0-5 (commit 0-2), 3-8 (commit 3-5),
6-10 (final, commit 6-10).

Stagger
~~~~~~~

The stagger gives each stream its own due slot in a round count shared by all
streams. A round timer counts ``ROUND_PERIOD`` cycles per round and advances
a phase counter ``g``, which goes to 0 when ``g + 1 >= W/2`` and otherwise to
``g + 1``. ``W`` here is the window size of the newest epoch, so a ``g`` left
at or above ``W/2`` by a smaller new ``W`` also steps to 0 (``g = 2`` with a
new ``W = 4``, for example). When the first round of a run of stream ``s`` is
buffered,

``k = (g - floor(s * W / 8)) mod (W/2)``

with ``W`` of that round's epoch, which is also the epoch of the run's first
window, and a ``g`` that is not below this ``W/2`` counts as 0. The round
counts as buffered after its rows are written, so ``k`` is taken from ``g``
in one cycle 4 to 9 cycles after the TLAST beat of the run's first round at
distance 9 and below, and 10 to 33 cycles after it above. The STAGGER register shows it from two cycles
after that until the next run of the stream takes its own. At distance 9 with
``W = 18`` four streams that start together get due slots 2, 2, 2 and 3
rounds apart, and streams that start at different times keep the slots of the
shared count.

Service
~~~~~~~

Ready windows are served round robin over streams, one stream's pending
window at a time. With basis "both" the X window is decoded, then the Z
window of the same rounds. A window's LOAD waits until the previous window of
the same stream and basis has written its buffer layer back, whatever the
time between the two windows. The rounds of the committed older half are
freed after the last basis has written back.

Syndrome buffer
---------------

The detection events that a window toggles are written back to the buffer at
most 9 cycles after the buffer takes the commit unit's write-back request,
whatever the input and the window loads are doing. The buffer takes a request
whenever no other write-back is under way.

Output
------

Records leave in the order they are committed, one beat per cycle while
``m_axis_tready`` is high. The records of one window follow each other with
no idle cycle, so the beats of a window that commits ``C`` rounds at
distance ``d`` take ``C * (1 + ceil(d * d / 64))`` cycles from the first to
the last in full-mask form and ``C`` cycles in logical form. The X records
of a correlated window are the exception: the Z load reads its marks from
the same store while they leave, and each mark read can hold the records
for one cycle, also between two beats of one record.

Input
-----

A round is one packet of one stream (the packet layout is in the interface
document). Detection events are the XOR of a round with the stream's previous
accepted raw round. The reference is zero after reset and after a final round,
and also after a dropped packet that carries the final mark. A dropped round
leaves the reference unchanged otherwise. Erasure flags are used raw.

Every accepted round takes the next sequence number of its stream, from 0
after reset, modulo ``2^32``. A run is the rounds of a stream from the first
round after reset or after an end of run up to and including the next end of
run.

A round is dropped whole for overflow when its stream has no free slot (each
stream has 64, and at distance 11 and above only stream 0 exists). It is
dropped whole for framing when its length is wrong for the format, or when
its stream is not below the configured stream count. A dropped packet that
carries the final mark marks the newest buffered round of the stream as end
of run, unless that round already is one or the stream holds no round of an
open run. A dropped round takes no sequence number.

Configuration
-------------

A set is the fields written to CONFIG together with the eight edge weights
staged in WEIGHTS, which the CONFIG write takes in, so a set always applies
whole. It is checked first and refused with BAD_CONFIG when the distance is
even or outside 3..17, the window is odd or outside 2..34, the basis field is
3, more than one stream is configured above distance 9, correlation is on
with a single basis, or a staged weight is out of range (see WEIGHTS in the
interface document). A refused set changes nothing, and a pending set stays
pending.

Every valid set is compared with the newest epoch, weights included. A set
equal to it cancels the pending set and opens nothing. Any other valid set
becomes the pending set and replaces an earlier one. The table holds four
epochs, and a round carries the epoch that is current when its first beat is
accepted.

A pending set that changes no format field (the edge weights and the
correlation field are not format fields) opens a new epoch at the next packet whose first beat is accepted, on any
stream. A write that takes effect in the cycle that first beat is accepted is
not seen by that packet and waits for the next one.

A pending set that changes a format field (distance, erasure, leakage flags, streams)
waits whole, including its window size, basis, noise model, output format,
correlation field and edge weights. It opens a new epoch at ingest at the first packet after every
stream's last round was final, and that packet is framed with the new
format. Here a stream's last round is its last packet that was accepted,
dropped for overflow, or dropped for framing with the final mark, and a
stream that has sent no such packet since reset counts as final. When all
four epochs are still in use, ingest holds that packet until one is free.
When the distance moves between 9 or below and 11 or above, ingest also
holds it until no round accepted before it is buffered, because the two
ranges lay their rounds out differently over the same buffer rows. Every
buffered round then belongs to a run that has ended, so the buffer empties
without further input once the last basis of each of their windows has
written back (see Service). That can come before their records have left
the output. The interface document bounds this hold in cycles at the ports.

An epoch is in use from the first beat of a round that carries it until the
round is dropped or its last record (the record of the last basis of its
window) has left the output. A set that changes no format field and needs a
new epoch while every epoch is in use is refused with EPOCH_FULL and changes
nothing. Ingest never holds a packet of a run that is under way for an
epoch, because the epochs in use can be freed only by rounds that would then
wait behind it. A format change is never refused for this, because its
switch comes after every run has ended, when the epochs in use are freed by
rounds already buffered.

Every window is decoded with the epoch of its first round. A run that is
under way when a format change is written therefore finishes wholly under
its old settings, and an in-place change reaches the first window that
starts with a round accepted after the change opened. Both bases of a
window share that epoch, so its Z decode takes marks from its X decode
exactly when the epoch has correlation on. The interface document
gives the exact cycles at which a write meets a packet or a record, and a
worked example.

Errors
------

.. csv-table::
   :header: Error, Effect, Flag, Counter

   no free slot, "round dropped whole, reference kept", OVERFLOW, DROP_OVF
   wrong packet length, "packet dropped whole, reference kept", FRAMING, DROP_FRAME
   stream not below the configured count, "packet dropped whole, reference kept", FRAMING, DROP_FRAME
   "invalid configuration or staged weight", "set refused, nothing changes", BAD_CONFIG, none
   every epoch in use, "set refused, nothing changes", EPOCH_FULL, none

A dropped packet with the final mark also clears the reference and ends the
run as described under Input. Sticky flags are cleared by writing one and
drive the interrupt through its mask.

Reset
-----

The block has one clock and one synchronous active-low reset. Reset clears
control state, the counters, the sequence numbers, the round timer and its
phase, the stagger values, the sticky flags, the interrupt mask and the valid
bits of the references, frames and observables, so they read as zero. The
buffered rounds are forgotten and the window in progress is abandoned. The
configuration returns to one epoch with distance 17, window 34, basis both,
phenomenological, erasure and leakage flags off, one stream, full-mask output and every edge
weight 2, with no set pending and ``ROUND_PERIOD`` 575. A reset of one
cycle is enough, and a longer one has the same effect.

While reset is asserted no ready or valid output is high, so no port accepts
or offers a transfer, and ``irq`` is low. A transfer offered in the first
cycle after reset ends is handled like any other. State that is always written before it is
read (the vertex-layer words, the buffer rows, the peeling list) is not
reset.
