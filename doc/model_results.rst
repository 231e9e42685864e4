Reference model results
=======================

The reference model (``dv/model``) is a C++17 transaction-level model of the
decoder written from the specification. It decodes every window with the
phase sequence of the array (LOAD, then MERGE, ODD and GROW until no cluster
is odd, then PEEL) and keeps the state after each phase in the 24-bit word
layout (root, growth count, full bits, defect, parity, busy), so the array
testbench can compare it word for word. On top of the window decoder it
models ingest (detection events, references, dropped rounds and end marks),
windows and the stagger, the commit rule with the write-back of crossing
time edges, the frames, the observables and the configuration epochs, whose
sets carry the eight edge weights.

Every window is decoded with its basis and the four class weights of that
basis, taken from the epoch of its first round. We give each spatial edge
the class of its physical orientation, worked out from where its two
stabilizers sit in the physical lattice, so in a Z window the array's NW-SE
ports fall in the NE-SW class. Boundary edges take the boundary weight, and
time edges and the open time boundary the time weight. GROW raises the
growth count of every odd vertex (it stops at 7), marks the vertex busy and
sets the full bits of its boundary edges that the new count reaches. The
MERGE that follows sets the full bits of neighbour and time edges from the
edge rule and then forms the clusters. A WEIGHTS write only stages its word,
and the next CONFIG write takes it into the set, which is refused as
BAD_CONFIG when a field is 0 or 8 and above.

Every decoded window checks its invariants in the model itself. Every
cluster at completion is even or rooted at the boundary, roots never
increase from one phase to the next, every full bit equals the edge rule and
both ends of a spatial edge agree, and the committed correction has the
committed detection events as its syndrome, crossing time edges included.
The peeled correction is also checked against the defects of every peeled
cluster, and an odd root at the end of the reverse pass is an error.

Comparison with release 1.0
---------------------------

With every weight 2 the decoder must be the unweighted decoder of release
1.0. ``make model-compare-release`` checks this on the model. It takes the
model of release 1.0 (``dv/model`` at commit 22f9b02) out of the
repository's history into the build folder, builds it next to the current
model with its namespace renamed, and runs both on the same inputs. Nothing
of the old model is kept in the tree, and any difference fails the target.

.. csv-table::
   :header: Input, What is compared

   "random windows, 100 per distance (3 to 17), basis, noise model and erasure setting: 1 to 2d layers, open or final, error rates up to 20%", "after every phase: root, defect, parity and busy bits, the growth count against the GROW phases in which the vertex was odd (at most 7), every full bit against both release halves; then the peeled edges, masks, write-back, growth steps, clusters, BFS entries and phase counts"
   "random runs, 12 per distance, noise model and erasure setting: one to four streams, basis X, Z or both, CONFIG writes between packets, mask or logical records", "every record (mask, flip, observable, epoch), the window statistics, both frames, observables and staggers, and the result of every CONFIG write"

Two fields are compared through a mapping, because their meaning changed.
After GROW the busy bits are the odd vertices, where release 1.0 marked both
ends of every half it set, so they are compared with the release's odd flags
of the ODD phase before. After GROW a neighbour or time edge also still
shows its state of the MERGE before, because the tiles set it in the next
MERGE, so it is compared with the release halves of that earlier phase.

Result of ``make model-compare-release`` (seed 1, about a minute):

.. csv-table::
   :header: Windows, Phases, Vertex words, Peeled edges, Runs, Lines compared, Differences

   "6,400", "55,046", "96,344,208", "481,934", 384, "19,061", 0

Accuracy
--------

Each shot is one run of ``d`` noisy rounds and a final perfect round.
Every noisy round flips each data qubit with probability ``p`` (Z and X
errors drawn independently) and each stabilizer measurement with probability
``p``. The final round adds no error and is measured without error. The
window is ``2d`` and the basis is "both", so a shot fails when either
observable after the run differs from the parity of the true error over its
support. Measured with ``make accuracy`` (every weight 2, 50,000 shots per
distance):

.. csv-table::
   :header: Distance, Window, Rounds per shot, Shots, Seed, X fails, Z fails, Shot failure rate

   5, 10, 6, 50000, 1000008, 32, 38, 1.4e-3
   9, 18, 10, 50000, 1000012, 1, 3, 8.0e-5

The target (distance 9 below distance 5 at ``p = 0.5%``) is met. These are
the figures of release 1.0 shot for shot, because the sampler draws the same
numbers with equal rates and the decoder with every weight 2 is the
unweighted one. The run takes about 45 seconds.

Weighted accuracy
-----------------

``make accuracy-weights`` measures what the weights buy under uneven noise.
Data errors have probability 0.2% (2,000 ppm, classes NWSE, NESW and
BOUNDARY of both bases) and measurement errors 2% (20,000 ppm, class TIME).
The weight formula of the interface document gives 7, 7, 4 and 7 in each
basis, so WEIGHTS is 0x74777477. A shot is built as in ``make accuracy``
with these rates, and every shot is decoded twice, once with every weight 2
and once with 0x74777477.

Shots come in blocks of 500, each with a seed of its own (seed 1), and a run
ends with the shortest run of blocks, taken in order, whose unweighted
failures reach 100. The figures therefore do not depend on the thread count
(``MODEL_THREADS``, 2 by default). The intervals are 95% Wilson score
intervals. Stopping at a failure count biases the unweighted rate upwards by
about 1% at 100 failures, far inside its interval.

.. csv-table::
   :header: Distance, Window, Shots, Decoder, X fails, Z fails, Failures, Shot failure rate, 95% interval

   5, 10, "123,000", every weight 2, 52, 48, 100, 8.13e-4, 6.69e-4 to 9.89e-4
   5, 10, "123,000", 0x74777477, 7, 10, 17, 1.38e-4, 8.63e-5 to 2.21e-4
   9, 18, "4,195,500", every weight 2, 56, 44, 100, 2.38e-5, 1.96e-5 to 2.90e-5
   9, 18, "4,195,500", 0x74777477, 5, 6, 11, 2.62e-6, 1.46e-6 to 4.70e-6

On the same shots at distance 5, 89 shots failed only without weights, 6
only with them and 11 with both, and at distance 9 the counts are 91, 2 and
9.

The weighted rate is below the unweighted one at both distances with the
95% intervals apart, by a factor of about 6 at distance 5 and 9 at distance
9. The weighted runs end with few failures (17 and 11), so their own
intervals are wide. Distance 5 took 35 seconds and distance 9 about an hour
with two threads on the shared machine.

Decode-cost estimate
--------------------

``make estimate`` streams phenomenological noise with ``p = 0.1%`` through
the model and converts each window's phases into cycles. This is an
estimate from the model and says nothing about the RTL's own timing. The
tile pipeline depth is read from ``rtl/include/kuf_defs.vh`` at run time,
and the tree depths (command, completion, access, min and token) follow
from the full-size build. The cost model is:

.. csv-table::
   :header: Step, Cycles

   LOAD, "command depth + 2 per layer"
   every MERGE, ODD and GROW, "command depth + pipeline depth + 2 x completion depth"
   MERGE and ODD propagation, "4 per hop (pipeline depth + 2 for a link) over the longest path from a root, plus the most vertex-layers one tile updates"
   MERGE tokens, "token depth + access round trip + one per token, when any token is sent"
   GROW, "one hop plus the most odd vertex-layers of one tile"
   PEEL, "min depth, then per cluster min depth + access round trip x (BFS depth + 1), plus 2 per BFS list entry"
   window latency, "16 (ingest) + X decode + Z decode + 100 (output), as in the budget table of the architecture plan"

Results of ``make estimate``:

.. csv-table::
   :header: Case, Rounds, Windows, Growth steps p99, Decode cycles p99, Latency p99, Worst X+Z pair, Cycles per window

   "d = 17, one stream, both bases", 2000, 234, 2, 629, 1273, 1261, 9775
   "d = 9, four streams, both bases", 20000, 17776, 2, 315, 657, 696, 5175

Under this cost model the latency target (99th percentile below 2,000
cycles) and the throughput target (every pair of decodes within the rounds
that one window commits) are met. Overflow is not modelled, because the
model has no buffer timing. The real figures come from the top-level
harness.

The cost model is still that of release 1.0. It has not been revised for
the weighted tile, in which GROW sends no message and MERGE finds the edges
that became full, and it has not been run with weights other than 2. With
every weight 2 the current model takes the phases of release 1.0, and the
figures above came out the same when measured again on it.

Limits
------

The model decodes a window as soon as it becomes ready in the order that
events are pushed, so an end mark that reaches the block after a window
became ready only affects later windows, which matches the specification.
The round timer is modelled from the cycle stamp of each pushed round,
counting whole ``ROUND_PERIOD`` intervals from the end of reset. A
testbench that cannot reproduce those stamps exactly can force the stagger
of a run from the STAGGER register. Ingest holding a packet while the next
epoch is busy is a timing effect and is not modelled.

MERGE is computed as a whole (full bits from the edge rule, then the
components), not message by message, so the model says nothing about the
order in which the tiles find newly full edges. That order is the subject
of the Murphi model of the weighted tile protocol.
