Reference model results
=======================

The reference model (``dv/model``) is a C++17 transaction-level model of the
decoder written from the specification. It decodes every window with the
phase sequence of the array (LOAD, then MERGE, ODD and GROW until no cluster
is odd, then PEEL) and keeps the state after each phase in the 24-bit word
layout, so the array testbench can compare it word for word. On top of the
window decoder it models ingest (detection events, references, dropped
rounds and end marks), windows and the stagger, the commit rule with the
write-back of crossing time edges, the frames and the observables.

Every decoded window checks three invariants in the model itself. Every
cluster at completion is even or rooted at the boundary, roots never
increase from one phase to the next, and the committed correction has the
committed detection events as its syndrome, crossing time edges included.
The peeled correction is also checked against the defects of every peeled
cluster, and an odd root at the end of the reverse pass is an error.

Accuracy
--------

Each shot is one run of ``d`` noisy rounds and a final perfect round.
Every noisy round flips each data qubit with probability ``p`` (Z and X
errors drawn independently) and each stabilizer measurement with probability
``p``. The final round adds no error and is measured without error. The
window is ``2d`` and the basis is "both", so a shot fails when either
observable after the run differs from the parity of the true error over its
support. Measured with ``make accuracy`` (50,000 shots per distance):

.. csv-table::
   :header: Distance, Window, Rounds per shot, Shots, Seed, X fails, Z fails, Shot failure rate

   5, 10, 6, 50000, 1000008, 32, 38, 1.4e-3
   9, 18, 10, 50000, 1000012, 1, 3, 8.0e-5

The target (distance 9 below distance 5 at ``p = 0.5%``) is met. The run
takes about 70 seconds.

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
