Tile models
===========

Three Murphi models check the vertex tile before and alongside its RTL. The
weighted protocol model covers the messages that tiles exchange under integer
edge weights, and the pipeline model the weighted tile's two stages, cycle by
cycle, including the peeling engine's accesses and contact pass. The protocol
model of release 1.0 covers that release's messages with half bits. ``make
model-weights`` preprocesses the weighted protocol model and builds it with
rumur, compiles it with ``cc -O2 -mcx16`` and runs it with two threads,
``make model-murphi`` does the same for the pipeline model and the release
1.0 protocol model, and ``make model`` runs all of them. A target fails when
a model reports an error, prints no result or runs past five minutes
(``MURPHI_LIMIT``, in seconds). No model runs in CI.

The two protocol models share their link wires (``model/murphi/tile_link.m``)
and their tokens and quiet MERGE checks (``model/murphi/tile_window.m``).
Each keeps its own scan lists and phase order, because the weighted tile has
no ODD phase any more. Murphi has no include, so the make targets pass each
model through the C preprocessor and rumur reads the copy in the build
folder, whose first line says how it was made.

Weighted message protocol
-------------------------

``model/murphi/tile_weights.m`` has the smallest graph in which messages of
the weighted MERGE cross. Layers 0 and 1 of one tile (A0 and A1) are joined
by a time edge, and A0 has a spatial neighbour B0 in the next tile, over a
link in each direction with the four-phase wires of the release 1.0 model.
B0 also has a spatial boundary port, and A1's UP bit is the open time
boundary when the window is not final. The start states cover every defect
pattern, the spatial, time and boundary weights 1 to 3 each, erasures on
both the spatial edge and B0's boundary edge or on neither, a final or a
non-final window, and three ID orders that put the smallest ID on A0, B0 or
A1.

Each vertex holds root, growth count g, parity, busy and its full bits, and
LOAD sets them as the word definition gives. In MERGE a busy vertex sends
its root and g on the link and pushes them over the time edge. A push lands
after any delay, in any order with the link wires. The receiver adds its own
g to the sender's and compares the sum with the class weight. If the edge
has just become full, the spatial receiver (or A0 for the time edge, which
holds its bit) sets the bit and turns busy so that it answers. A1 holds no
bit for its down edge. It reads A0's UP bit, only turns busy, and its push
down makes A0 set the bit. Roots are compared across a stored full bit only.

A quiet MERGE is followed by GROW while an odd root is left, and GROW floods
the odd flag and grows in one phase. Its scan list is parity without busy.
A scanned vertex sends ODD on its full link and pushes ODD over a full time
edge, increments g, sets each boundary bit that the new g reaches, keeps
parity only if it is its own root, and turns busy. An ODD message sets
parity only on a receiver whose parity and busy are both clear, and does not
set busy, so the receiver joins the scan list and grows in turn. Tokens are
those of the release 1.0 model.

The model checks that

* after a quiet MERGE both ends of the spatial edge hold the same full bit,
  every full bit equals the edge rule computed from the growth counts, every
  root is the minimum ID of its component (0 when the component holds a full
  boundary bit), parity sits on the root only and no vertex is busy;
* after a quiet GROW every word equals the one that the former ODD phase
  followed by the former GROW would leave, taken from a snapshot at the GROW
  command. Every vertex of an odd cluster has grown by exactly one and is
  busy, every other vertex kept its count and is not busy, roots and
  neighbour full bits are unchanged, the boundary bits are the old ones plus
  those that the new counts reach (and equal the edge rule), and only roots
  keep their parity;
* a ROOT message arrives only in MERGE and an ODD message only in GROW;
* a full bit is never set before the edge rule holds, no root is ever above
  its own ID, every link walks the four-phase order and a quiet array has
  nothing in flight;
* from every state a quiet array can still be reached (a rumur liveness
  property), so no order of messages keeps a phase going for ever. The
  number of phases in a window is bounded, so this is the same as reaching
  the end of the window, and the proof takes fewer passes.

Three growth steps per window keep g at 3 or less, which covers every weight
of the model but never reaches the saturation at 7.

``make model-weights`` runs the model twice. The first run compares roots
over stored full bits only, as the architecture states the rule. The second
(``COMPARE_ON_RULE`` set by the make target in a copy) also compares them
over an edge that the rule makes full before its bit is stored, which only
the layer above a time edge ever sees, and which is what the tile does.

.. csv-table::
   :header: Run, States, Rules fired, Result, Time with two threads

   roots over stored full bits, "3,951,718", "12,153,240", no error, 109 s
   roots also over edges the rule makes full, "3,729,541", "11,471,148", no error, 100 s

The search took under 30 s of each run and the liveness proof the rest.
Every time in this document was taken in one ``make model`` run, which took
5 minutes 14 seconds with its compiles, while other jobs kept the machine's
eight cores busy (load average 16 to 23). Before the erasures were coupled,
the first run had 8,931,268 states and took 426 s under a similar load with
the same liveness property, past the limit.

Message protocol of release 1.0
-------------------------------

``model/murphi/tile_protocol.m`` has three vertices in a row, joined by two
edges with a link in each direction, and a boundary edge on the last vertex.
Every defect pattern of the three vertices is a start state. A window
manager rule runs MERGE, ODD and GROW for up to three growth steps and ends a
phase only when no tile reports activity, as the completion tree does.

The model keeps the separate ODD phase of release 1.0. Its GROW sends GROW
messages that complete half bits, so a flood in the same phase could cross
an edge that the phase itself made full. The weighted GROW changes no
neighbour full bit, which is what allows the tile redesign to merge the two
phases.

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

.. csv-table::
   :header: Run, States, Rules fired, Result, Time with two threads

   ``make model-murphi``, "506,810", "2,068,726", no error, 5 s

Weighted pipeline
-----------------

``model/murphi/tile_pipeline.m`` is one weighted tile with two layers joined
by a time edge and one spatial port, cycle by cycle. The layer word holds
root, growth count g, the full bits of the spatial port, of a spatial
boundary port and of UP, parity and busy. Layer 1 has no bit for its down
edge and reads the UP bit of layer 0 instead, as the tile does. Layer 1's UP
bit is the open time boundary when the window is not final.

Across the spatial port sits one neighbour vertex for each layer. It keeps
its own g, full bit, root, busy bit and odd flag, and takes our messages
with the same edge rule, root compare and ODD rule as the tile, so the two
ends of the edge can be compared. Its timing is free. It sends when it has a
listed vertex in any cycle the link allows, acknowledges after any delay,
and a token leaves the tile in any cycle. Tokens for the tile's own roots
come back as TOGGLE_PAR. At the GROW command every neighbour vertex that is
its own root chooses whether its cluster is odd. In GROW a neighbour vertex
with the odd flag and without busy sends ODD over a full edge, grows and
turns busy, as our vertices do. The spatial boundary port sits on the tile,
on the neighbour or on neither, so root 0 also arrives over the link.

A start state is the window after LOAD with every count at 0: a defect on
either layer or both, the spatial edge of layer 0 erased or not, the
boundary port placement, a final or an open window, and one of three weight
sets. The sets give (spatial, time, boundary) as (1, 2, 3), (2, 3, 1) and
(3, 1, 2), so every class takes every weight from 1 to 3 against different
weights in the other classes. Three growth steps per window take g to 3,
which reaches every weight of these sets. The saturation at 7 needs more
steps, so a late window starts every count at 5, with every vertex busy and
the boundary bits the rule gives, and its third step holds an odd vertex at
7. Late windows are final, with no boundary port and weight 1 in every
class. No LOAD gives such a store, since its edges have not yet been filled,
but every check must hold from it all the same.

A quiet MERGE is followed by GROW while the tile or the neighbour has an odd
root, and by PEEL otherwise. When the three growth steps are used up with an
odd root left, the window ends without PEEL. In PEEL a peeling engine issues
READ, MARK and READ_MARK accesses to either layer, and at most one contact
pass, whose beats for layers 0 and 1 come in consecutive cycles with no
access between them. It stops once its last job has left the tile. A READ or
READ_MARK is issued only while the tile has no message, push or token
pending. That rule is a guard of the engine's rule, and the model checks
what it protects with an assertion at every load of the message register.

One rule is one clock cycle. It holds the tables of the RTL:

* the stage 0 priority (load slot, which carries the contact beats, then
  accesses and toggles, push up, push down, link message, scan);
* the need that stage 0 passes on, which is the class weight less the
  sender's g and never below 0, or the boundary weight less 1 for a GROW
  scan;
* the stage 1 read, update and write of one layer, where a ROOT message sets
  the port's bit and turns busy when g reaches the need on an edge that is
  not yet full, and compares roots when the edge is full or g reaches the
  need;
* the GROW scan, which sends ODD on every full neighbour port and full time
  edge, raises g of a vertex with parity (held at 7), fills the spatial
  boundary bit when the old g reaches the need and the open time boundary
  when the new g reaches the time weight, keeps parity only on a root and
  sets busy;
* the ODD receiver, which sets parity only when parity and busy are both
  clear and leaves busy alone;
* the contact job, which writes parity as the OR of the full bits of the
  boundary-role ports (the spatial boundary port, and UP on the top layer of
  an open window) and changes nothing else;
* busy as a bit of each word that only stage 1 writes, so no command touches
  it;
* the single message register shared by messages, pushes and the token,
  which scans, contact jobs and target reads load, and from which the access
  response takes its root and growth one cycle after the read;
* the GROW list of parity without busy, and the search that alternates
  between the scan and the odd probe while the tile grows and runs only the
  probe in PEEL.

The only stalls are those of the RTL. A scan waits for a free output
register, which includes the neighbour's acknowledge of the last message,
and for the previous scan to leave stage 1. Activity is held for one cycle
after a job leaves stage 1. A command follows two quiet cycles of the tile,
the neighbour and the token return. The model checks that

* a scan only takes a vertex that is on its phase's list, and no vertex
  grows twice in a GROW step;
* the message register is never loaded while a message, push or token is
  pending, and a read response carries the root and g of the word read;
* a cycle of MERGE or GROW with no activity term set has no listed vertex
  and no job in the pipeline, and a command always finds the tile quiet;
* no full bit at either end of the spatial edge, on the time edge or on a
  boundary is set before the edge rule holds, and no full bit is cleared;
* no write lowers g or raises a root, GROW changes no root, and PEEL changes
  no root, count or full bit;
* after a quiet MERGE no vertex is busy, both ends of the spatial edge hold
  the same full bit, every full bit equals the edge rule, every root of the
  tile and of the neighbour is the minimum ID of its component (0 when the
  component holds a full boundary bit), parity sits on roots only and
  ``cpl_odd`` is right;
* after a quiet GROW every word equals the one that the former ODD phase
  followed by the former GROW would leave, from a snapshot at the command.
  The odd clusters are the components that hold a root with parity or a
  neighbour root that chose odd, every vertex of them on both sides of the
  spatial port has grown by exactly one (or stayed at 7) and is busy, every
  other count is unchanged, no spatial or time full bit has changed, the
  boundary bits follow the edge rule and only roots keep their parity;
* a ROOT message arrives only in MERGE, an ODD message only in GROW, and
  PEEL sends nothing;
* in PEEL every parity bit is clear until the layer's contact job has
  written, after which it equals the word's boundary contact, and a vertex
  with boundary contact has root 0;
* no state is stuck (rumur's deadlock check), and from every state of MERGE
  and GROW a command can still be reached (a liveness property). PEEL always
  ends, and the number of phases is bounded, so this is the same as reaching
  the end of the window.

.. csv-table::
   :header: Run, States, Rules fired, Result, Time with two threads

   ``make model-murphi``, "2,105,651", "8,392,130", no error, 100 s

The search took 54 s and the liveness proof the rest.

The model leaves out loads other than the contact beats, accesses to a
neighbouring tile's word, a second spatial port and the weights of the other
diagonal class, the neighbour's own time edge and the rest of its tile,
tokens raised by the neighbour's defects, a second token in flight, erasures
on the boundary port and on layer 1, and the other 24 weight sets. It has no
min tree, so the settle count after the contact pass and the DEFECT and
BOUNDARY samples are not modelled. Its engine issues its accesses in any
order, and does not follow the peeling engine's own order (a root read that
returns 0 before the contact pass, every contact vertex marked before the
next DEFECT sample). Both layers are always loaded, so the stale busy bits
of layers at or above the window's depth do not occur. The weighted protocol
model covers every weight set on its graph. A neighbour root may call its
cluster odd whatever the parity of our vertices, which allows more growth
than an array would, never less.

Where the architecture leaves the order open or states a rule the tile does
not use, the model follows the RTL. Roots are compared when the edge is full
or the rule has just made it full (the rule of the second weighted protocol
run), MERGE sends ROOT with g on every neighbour port whether or not it is
full, a toggle on a vertex that is no longer a root makes it busy, and the
two boundaries of a GROW scan are tested as the RTL does, one against the
old g and the need from stage 0, the other against the new g. The contact
job loads the message register as a scan does, since the RTL runs it as a
scan-source job. No difference between the model and the RTL is known.

Findings
--------

No model finds an error in the design it describes. The checks that the
tile redesign added were also run on copies of the current models, each
with one deliberate change, to see whether they can fail. These are test
bugs, never switches in the product.

.. csv-table::
   :header: Model, Deliberate change, Result

   weights, ODD receiver ignores busy, "odd flag left on a non-root after GROW (2,841,666 states)"
   weights, ODD receiver also sets busy (the former ODD rule), "odd vertex did not grow exactly once (786,545 states)"
   weights, GROW scan sends no ODD push over the time edge, "odd vertex did not grow exactly once (737,348 states)"
   pipeline, ODD receiver also sets busy, "odd vertex did not grow exactly once (77,280 states)"
   pipeline, GROW scan floods only the spatial port, "odd vertex did not grow exactly once (354,361 states)"
   pipeline, contact job ignores the open time boundary, "contact invariant fails in PEEL (178,261 states)"
   pipeline, READ_MARK does not set busy, "no error (2,105,651 states, see below)"
   pipeline, "reads also in MERGE and GROW under the same pending rule, while stage 1 holds a job", "message register loaded while a message is pending (1,016 states)"

The pipeline model passes the copy in which READ_MARK does not set busy.
Nothing in the model reads busy during PEEL, because it has no min tree, so
its marks are not checked.

The last row is a finding about the access rule rather than a test of a
check. The rule looks at the tile's registers when the read reaches stage 0,
but a scan in stage 1 in that same cycle loads the message register and
raises the link request, and the read then reloads the register in the next
cycle while the message is pending. In PEEL no scan runs, so the rule holds
there. A read outside PEEL would also have to wait for stage 1 to hold no
scan.

The table below was run on the models as they stood before the tile
redesign, with the ODD phase, and was not repeated on the current models.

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
   pipeline, spatial receiver of a newly full edge does not turn busy, ends of the spatial edge disagree after MERGE
   pipeline, layer 1 does not turn busy on a newly full down edge, "no error in the search, liveness stopped unfinished (see below)"
   pipeline, GROW scan fills the boundary port at the full weight instead of the weight less 1, boundary bit differs from the edge rule after GROW
   pipeline, stage 0 leaves the sender's g out of the need on the link, spatial bit differs from the edge rule
   pipeline, roots compared over every port whether or not the edge is full, root is not the component minimum
   pipeline, scan ignores pending pushes in its output check, "no error in 460,000 states, stopped (stage 0 never picks a scan while a push waits)"
   pipeline, scan ignores the neighbour's acknowledge in its output check, ends of the spatial edge disagree after MERGE
   pipeline, GROW holds g at 6 instead of 7, odd vertex did not grow by one (found in a late window after about a million states)

Each failing case of the weighted model becomes a directed tile test with
its weights, defects, message order and expected words. The weighted cases
cover an answer to a newly full spatial edge, the busy upper layer that makes
the lower layer set the time bit, a message on a port that is not yet full,
no root compare across an edge that is not full, a boundary bit set at g
equal to the weight, the sum of both counts, and an equal root that must not
wake the receiver. The failing cases of the pipeline model, and those of
the current models, have not been turned into directed tile tests.

The pipeline model passed the copy in which layer 1 ignores a newly full
down edge because its graph has no cycle of full edges. When the down edge
fills, the two layers always hold different roots, so the root compare
wakes layer 1 and its answer sets the time bit. A cycle through the
neighbour's own time edge could give both layers the same root. The copy of
the weighted protocol model with the same change fails, as the table shows.

The two failing cases of the release 1.0 pipeline model are directed tests
of the tile testbench. The GROW receiver case is "odd time chain": vertex
(0, 2) grows first and pushes GROW over its full time edge to (1, 2), which
is odd and has not grown yet. The activity hold case is the testbench's rule
that once every tile is quiet in a phase, nothing may become active again.

Decisions
---------

GROW keeps its list in the tile's columns (parity without busy) rather than
in a sweep pointer, which saves the pointer and its layer mask. Every vertex
that grows sets busy, so it leaves the list, takes no second odd flag, and
the next MERGE starts from all the vertices that grew. An ODD receiver must
not set busy, or it would never be scanned and never grow. Both models fail
on that rule, as the findings show, and the release 1.0 models failed on the
same rule for the GROW receiver.

The merged GROW is checked against the words of the former two phases
rather than against a fresh formula, because the redesign promises exactly
those words. The snapshot at the GROW command holds the odd flags that the
former ODD phase would have left, computed from the components over stored
full bits.

The pending rule for reads is a guard of the engine's rule, because it is a
promise of the peeling engine, not of the tile. What it protects, a message
register that no load overwrites while a message, push or token waits on
it, is an assertion in the cycle, so it also covers scans and contact jobs.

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

The liveness properties ask for a quiet array (or a command of the window
manager) rather than the end of the window. The two are the same because a
window has a bounded number of phases, and rumur proves the nearer goal in
fewer passes over the states, which halved the weighted model's run time.
The pipeline's cycle rules for MERGE and GROW and for PEEL are separate
rulesets, so each state evaluates only the guards of its own phase.

To stay within five minutes, the weighted model puts erasures on both
edges or on neither, and no longer has an erasure on one edge alone. The
pipeline model still has an erasure on the spatial edge alone.

The weighted model's graph is a path, so it has no cycle of full edges, no
second spatial port, no spatial edge in layer 1, and IDs in three of
the six orders. Its growth counts stay at 3 or less. The pipeline model has
a spatial edge in both layers but its graph is also a path, its IDs come in
one order, and it has three of the 27 weight sets.

Writing the models needed a few choices that the architecture leaves open. The
window manager waits for global quiet and nothing more, the neighbour sends
only messages of the current phase, a token is a toggle with any delay, and
idle fields (link data, the GROW snapshot, the message register without a
pending message or response, stage 1 fields of an empty stage) are undefined
so that they do not multiply the states.
