Tile models
===========

Two Murphi models check the vertex tile before and alongside its RTL. The
first covers the messages that tiles exchange over their links, the second
the pipeline inside one tile, cycle by cycle. ``make model`` builds both with
rumur, compiles them with ``cc -O2 -mcx16`` and runs them with two threads.
The target fails when a model reports an error, prints no result or runs
past five minutes. Neither model runs in CI.

Message protocol
----------------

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

Pipeline
--------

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

Findings
--------

Neither model finds an error in the design as built. Each was also run on
copies with one deliberate change, to see that its checks can fail. These
are test bugs, never switches in the product.

.. csv-table::
   :header: Model, Deliberate change, Result

   protocol, a GROW receiver always turns busy, growth differs from the synchronous rule
   protocol, sender not counted as active, a phase ends with a message in flight
   protocol, receiver's acknowledge not counted as active, no error (the sender's term covers the message)
   pipeline, no one-cycle hold of activity after the last job, a quiet cycle with a listed vertex
   pipeline, a GROW receiver always turns busy, a scan takes a vertex off its list
   pipeline, scans allowed in back-to-back cycles, no error (the scan and the probe alternate anyway)

The two failing cases are directed tests of the tile testbench. The GROW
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

Writing the models needed a few choices that the architecture leaves open. The
window manager waits for global quiet and nothing more, the neighbour sends
only messages of the current phase, a token is a toggle with any delay, and
idle fields (link data, the GROW snapshot, stage 1 fields of an empty stage)
are undefined so that they do not multiply the states.
