Tile models
===========

Three Murphi models check the vertex tile before and alongside its RTL. The
weighted protocol model covers the messages that tiles exchange under integer
edge weights. The two models of release 1.0 cover the same messages with half
bits and the pipeline inside one tile, cycle by cycle. ``make model-weights``
builds the first with rumur, compiles it with ``cc -O2 -mcx16`` and runs it
with two threads, ``make model-murphi`` does the same for the other two, and
``make model`` runs all three. A target fails when a model reports an error,
prints no result or runs past its limit (15 minutes for each weighted run,
five for the others). No model runs in CI.

Weighted message protocol
-------------------------

``model/murphi/tile_weights.m`` has the smallest graph in which messages of
the weighted MERGE cross. Layers 0 and 1 of one tile (A0 and A1) are joined
by a time edge, and A0 has a spatial neighbour B0 in the next tile, over a
link in each direction built as in the release 1.0 model. B0 also has a
spatial boundary port, and A1's UP bit is the open time boundary when the
window is not final. The start states cover every defect pattern, the
spatial, time and boundary weights 1 to 3 each, an erasure on the spatial
edge and on B0's boundary edge, a final or a non-final window, and three ID
orders that put the smallest ID on A0, B0 or A1.

Each vertex holds root, growth count g, parity, busy and its full bits, and
LOAD sets them as the word definition gives. GROW sends nothing. Every odd
vertex increments g, turns busy and sets each boundary bit that the new g
reaches. In MERGE a busy vertex sends its root and g on the link and pushes
them over the time edge. A push lands after any delay, in any order with the
link wires. The receiver adds its own g to the sender's and compares the sum
with the class weight. If the edge has just become full, the spatial
receiver (or A0 for the time edge, which holds its bit) sets the bit and
turns busy so that it answers. A1 holds no bit for its down edge. It reads
A0's UP bit, only turns busy, and its push down makes A0 set the bit. Roots
are compared across a stored full bit only. ODD floods over full bits, with
A1 reading A0's UP bit. Tokens and the window manager are those of the
release 1.0 model.

The model checks that

* after a quiet MERGE both ends of the spatial edge hold the same full bit,
  every full bit equals the edge rule computed from the growth counts, every
  root is the minimum ID of its component (0 when the component holds a full
  boundary bit), parity sits on the root only and no vertex is busy;
* after a quiet ODD the odd flag covers exactly the odd clusters;
* after a quiet GROW every odd vertex has grown by one, every other vertex
  kept its count, no neighbour full bit changed, the boundary bits follow
  the edge rule and only roots keep their parity;
* no message arrives outside MERGE and ODD, so GROW is silent;
* a full bit is never set before the edge rule holds, no root is ever above
  its own ID, every link walks the four-phase order and a quiet array has
  nothing in flight;
* from every state the window can still finish (a rumur liveness property),
  so no order of messages keeps MERGE going for ever.

Three growth steps per window keep g at 3 or less, which covers every weight
of the model but never reaches the saturation at 7.

``make model-weights`` runs the model twice. The first run compares roots
over stored full bits only, as the architecture states the rule. The second
(``COMPARE_ON_RULE`` set by the make target in a copy) also compares them
over an edge that the rule makes full before its bit is stored, which only
the layer above a time edge ever sees, and which is what the tile does.

.. csv-table::
   :header: Run, States, Result, Time with two threads

   roots over stored full bits, "8,956,480", no error, 450 s
   roots also over edges the rule makes full, "8,252,395", no error, 398 s

About a quarter of each time is the search and the rest the liveness proof.
The times were taken on a machine busy with other runs, where the whole
target took 15 minutes.

Message protocol of release 1.0
-------------------------------

``model/murphi/tile_protocol.m`` has three vertices in a row, joined by two
edges with a link in each direction, and a boundary edge on the last vertex.
Every defect pattern of the three vertices is a start state. A window
manager rule runs MERGE, ODD and GROW for up to three growth steps and ends a
phase only when no tile reports activity, as the completion tree does.

Each link keeps the sender's request, the request as the receiver sees it,
the receiver's acknowledge and the acknowledge as the sender sees it. The
wires copy their register one step at a time, in any interleaving with the
rest of the system, so the model covers every number of retiming slices.
Message data is undefined while a link is idle. Parity tokens are a toggle in
flight towards the root, which lands as TOGGLE_PAR does and marks a vertex
that has lost its root role busy again.

A message whose kind is not the receiver's phase is an error, so a message
left in flight across a phase change is found. The model also checks:

* every link walks the four-phase order (request, acknowledge, request
  falls, acknowledge falls) and a sender only writes an idle link;
* when no tile is active, no link holds a message;
* after a quiet MERGE every root is the minimum ID of its component (0 when
  it reaches a fully grown boundary edge), parity sits on the root only and
  equals the cluster's defect parity, and no vertex is busy;
* after a quiet ODD the odd flag covers exactly the odd clusters;
* after a quiet GROW every half and the boundary-half bit follow the
  synchronous formula of the specification from the state at the command,
  and only roots keep their parity;
* no root is ever above its own ID.

The model explores 506,810 states in about 10 seconds and finds no error.

Pipeline of release 1.0
-----------------------

``model/murphi/tile_pipeline.m`` is one tile with two layers joined by a
time edge and one spatial neighbour port. The neighbour may send up to two
messages of the current phase's kind in each phase (root 1 or 3, either
layer), acknowledge our requests after any delay and take a token in any
cycle. Tokens for the tile's own roots come back as TOGGLE_PAR. The start
states are every store a quiet MERGE can leave (roots, spatial and time
halves, parity on roots), with the vertices on grown edges busy.

One rule is one clock cycle. It holds the tables of the RTL: the stage 0
priority (toggle, push up, push down, link message, scan), the stage 1 read,
update and write of one layer, the single output register shared by
messages, pushes and the token, the busy column loaded from parity by the
ODD command, the GROW list of parity without busy, and the search that
alternates between the scan and the odd probe. The only stalls are those of
the RTL: a scan waits for a free output register and for the previous scan
to leave stage 1. A command follows after two quiet cycles. The model checks
that

* a scan only takes a vertex that is on its phase's list, and no vertex
  grows twice or is skipped in a GROW step;
* a scan never finds the output register occupied;
* a cycle with no activity term set has no listed vertex and no job in the
  pipeline;
* after MERGE no vertex is busy, parity sits on roots only, both ends of a
  full time edge share their root and ``cpl_odd`` is right;
* after ODD the odd flag has crossed every full time edge;
* no message arrives outside its phase and no root rises.

It leaves out loads, READ and MARK accesses (each is one stage 1 job like
the toggle), boundary edges, a second spatial port, IDs above 4 and a second
token in flight. Six phases per window keep it at 830,150 states, about two
minutes with two threads.

The pipeline model still has half bits and GROW messages. It has not been
redone for the weighted word, so the weighted tile's pipeline (the read of
the lower layer's UP bit by the layer above, and the add and compare beside
the root compare) is checked by the tile testbench and the proofs only.

Findings
--------

No model finds an error in the design it describes. Each was also run on
copies with one deliberate change, to see that its checks can fail. These
are test bugs, never switches in the product.

.. csv-table::
   :header: Model, Deliberate change, Result

   weights, spatial receiver of a newly full edge does not turn busy, ends of the spatial edge disagree
   weights, no receiver of a newly full edge turns busy, time bit differs from the edge rule
   weights, A1 ignores a newly full down edge, time bit differs from the edge rule
   weights, MERGE sends only on full ports (the release 1.0 rule), spatial bit differs from the edge rule
   weights, roots compared across edges that are not full, root is not the component minimum
   weights, boundary bit set only when g exceeds the weight, boundary bit differs from the edge rule after GROW
   weights, receiver adds its own g twice, a full bit set before the edge rule holds
   weights, an equal incoming root also makes the receiver busy, liveness fails (MERGE never ends)
   protocol, a GROW receiver always turns busy, growth differs from the synchronous rule
   protocol, sender not counted as active, a phase ends with a message in flight
   protocol, receiver's acknowledge not counted as active, no error (the sender's term covers the message)
   pipeline, no one-cycle hold of activity after the last job, a quiet cycle with a listed vertex
   pipeline, a GROW receiver always turns busy, a scan takes a vertex off its list
   pipeline, scans allowed in back-to-back cycles, no error (the scan and the probe alternate anyway)

Each failing case of the weighted model becomes a directed tile test with
its weights, defects, message order and expected words. The weighted cases
cover an answer to a newly full spatial edge, the busy upper layer that makes
the lower layer set the time bit, a message on a port that is not yet full,
no root compare across an edge that is not full, a boundary bit set at g
equal to the weight, the sum of both counts, and an equal root that must not
wake the receiver.

The two failing cases of release 1.0 are directed tests of the tile testbench. The GROW
receiver case is "odd time chain": vertex (0, 2) grows first and pushes GROW
over its full time edge to (1, 2), which is odd and has not grown yet. The
activity hold case is the testbench's rule that once every tile is quiet in
a phase, nothing may become active again.

Decisions
---------

GROW keeps its list in the tile's columns (parity without busy) rather than
in a sweep pointer, which saves the pointer and its layer mask. That only
works if a GROW receiver that is itself odd and has not grown yet stays off
the busy column, so a receiver sets busy only when its parity is clear, and
every vertex that grows sets busy, so the next MERGE starts from all odd
vertices and all receivers. Both models fail on the simpler rule in which
every receiver turns busy, and pass on the rule as built.

Activity is held for one cycle after a job leaves stage 1, because the
search alternates between the scan and the probe and may not see the busy
bit the job wrote until then. The pipeline model fails without that hold.

The receiver's activity term is kept although the protocol model shows it
redundant, because it costs one OR input and keeps the completion argument
local to each tile.

Under the architecture's rule, A1 waits for A0 to set the time bit and
answer before it adopts a root over a newly full down edge, which costs one
push each way. The tile compares on the edge rule instead and adopts the
root with the first push. The model passes with either rule.

The weighted model's graph is a path, so it has no cycle of full edges, no
second spatial port, no spatial edge in layer 1, and IDs in three of
the six orders. Its growth counts stay at 3 or less.

Writing the models needed a few choices that the architecture leaves open. The
window manager waits for global quiet and nothing more, the neighbour sends
only messages of the current phase, a token is a toggle with any delay, and
idle fields (link data, the GROW snapshot, stage 1 fields of an empty stage)
are undefined so that they do not multiply the states.
