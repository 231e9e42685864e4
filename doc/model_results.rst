Reference model results
=======================

The reference model (``dv/model``) is a C++17 transaction-level model of the
decoder written from the specification. It decodes every window phase by
phase (LOAD, then MERGE, ODD and GROW until no cluster is odd, then PEEL,
where the array's GROW is the model's ODD and GROW steps together) and keeps
the state after each phase in the 24-bit word
layout (root, growth count, full bits, defect, parity, busy), so the array
testbench can compare it word for word. On top of the window decoder it
models ingest (detection events, references, dropped rounds and end marks),
windows and the stagger, the commit rule with the write-back of crossing
time edges, the frames, the observables, the configuration epochs, whose
sets carry the eight edge weights, and the leakage flags.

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

``make target-accuracy-weights-rtl`` sends the first of these shots through
the block, in the same blocks and order. Each chunk of 10 shots is sent with
every weight 2 and then again with 0x74777477, which is written to WEIGHTS
and taken in by a CONFIG write once every record of the chunk before has
left. Every record is compared with the model bit for bit, the true error of
every shot must leave no residual syndrome, and the model counts the
failures of each setting. The step stops at the first difference, so a run
that passes has none. The run below used the optimised full-size build with
the design RTL of commit 28651c9 and 33 minutes per distance
(``ACCURACY_WEIGHTS_MINUTES=33``), on a machine whose other jobs left it a
small share of two cores (17 cycles a second at d = 9).

.. csv-table::
   :header: Distance, Shots per setting, Records compared, Differences, Failures with every weight 2, Failures with 0x74777477

   9, 20, 800, 0, 0, 0
   5, 100, "2,400", 0, 0, 0

So few shots say nothing about the rates. At the model's unweighted rates
they hold about 0.0005 expected failures at d = 9 and 0.08 at d = 5. The
run shows only that the block decodes them as the model does under both
weight settings. The model's counts equal those of ``kuf_model_run weights``
over the same first shots. The rates come from ``make accuracy-weights``.

Correlated decoding
-------------------

With correlation on, the model decodes the X window first and keeps the
masks of its records, one per commit layer in physical order. It widens
each mask by the boundary pairs and ORs it with the round's erasure flags
before placing the image through the Z rotation, so a marked edge is full
after LOAD like an erased one. Buffer layers take the flags alone, and with
erasure off the Z image holds the marks alone. This happens in the model's
window decode, the same code that the top-level harness calls, so the
harness compares the RTL against it. The X window, the records, the frames
and the observables are formed as before. The window statistics show
whether a window was decoded under a correlated set and how many
qubit-layers its Z decode took as marked.

``make test-model`` checks the rule with directed and random runs.

.. csv-table::
   :header: Test, What it checks

   correlation set, "correlation with one basis refused with BAD_CONFIG, part of the set but not of the format, opens at the next packet"
   widening, "at d = 3, 5, 9 and 17 the pairs of the rule equal the two boundary qubits of every X vertex that has two, a mark on each qubit widens to its pair alone, the corners stay unpaired"
   review cases, "d = 3 Y on (1, 0), a Y on every boundary qubit at d = 3 and 5, a buffer-region Y with and without a commit-region boundary cluster, Z(0, 0) with X(1, 0) and with X(2, 0)"
   erasure and weights, "marks ORed with commit and buffer flags, a mark on an erased qubit, marked edges full after LOAD with Z weights 7, 1, 7 and 7"
   random runs, "64 runs at d = 3 to 9 with depolarizing noise, erasure on and off and random weights, decoded with correlation off and on. The X records, frame and windows are the same, and every Z image equals the rule worked out from the X window's own masks"
   Pauli noise, "pure X, Y and Z, the rates each basis sees, outcome frequencies, the exact draw sequence"

The review cases give the following. A Y on (1, 0) at d = 3 is recorded by
the X decode on (0, 0), the first boundary port of its vertex in port
order. The widened marks are (0, 0) and (1, 0), and the Z decode corrects
(1, 0) with no logical error. With the mark on (0, 0) alone the same Z
window corrects (0, 0) and (2, 1), which with the error on (1, 0) is a
logical X. A Y on any boundary qubit at d = 3 and d = 5 decodes with no
logical error. In a copy of the model without widening, only the Y on
(1, 0) at d = 3 failed. In the buffer-region case the peel of the
commit-region cluster does walk into the buffer region. The Z decode of
that window (defects, peeled edges, records, write-back, growth steps and
the words its buffer layers load) is the same with and without the
cluster, and only its commit layer holds the cluster's own marks. For Z(0, 0) with X(1, 0) the marks (0, 0) and (1, 0) happen to
cover the X error, and both settings decode it. For Z(0, 0) with X(2, 0) no
X error backs the mark, the Z decode corrects (0, 0) and (1, 0) and leaves
a logical X, while without correlation the decode is correct.

The sampler has a Pauli mode for these runs. Every noisy round takes one
uniform number ``u`` per qubit, which gives X when ``u < px``, Y when
``px <= u < px + py`` and Z when ``px + py <= u < px + py + pz``. A Y
flips the qubit in both bases. Erasures and measurement errors are drawn
after it as before. The independent sampler and its draws are unchanged.
``make accuracy`` and the distance-5 run of ``make accuracy-weights`` gave
the figures above again, and the distance-9 weighted run was not repeated.

Correlated accuracy
~~~~~~~~~~~~~~~~~~~

``make accuracy-corr`` decodes every shot twice, with correlation off and
on. Shots are built as in ``make accuracy`` (``d`` noisy rounds and a
perfect final round, ``W = 2d``, basis "both", every weight 2), and a shot
fails when either observable is wrong. Data errors are depolarizing at 1.5%
(X, Y and Z 0.5% each) and measurement errors 1%, so each basis sees 1.0%
data flips. Beside them we ran independent X and Z flips of 1.0% per basis
with the same measurement errors, where a Y occurs only when both flips
meet. Shots come in blocks of 500 seeded as in the weighted run (seed 1),
and each run ends with the shortest run of blocks whose failures without
correlation reach 1,000. The target asks for at least 100. At 100 the
distance-5 intervals overlapped (107 against 89 failures on the first
9,000 shots), so we stop at 1,000 for every run. The intervals are 95%
Wilson score intervals.

.. csv-table::
   :header: Noise, Distance, Shots, Correlation, X fails, Z fails, Failures, Shot failure rate, 95% interval

   depolarizing, 5, "89,000", off, 509, 508, "1,003", 1.13e-2, 1.06e-2 to 1.20e-2
   depolarizing, 5, "89,000", on, 509, 318, 814, 9.15e-3, 8.54e-3 to 9.79e-3
   depolarizing, 9, "503,000", off, 491, 513, "1,001", 1.99e-3, 1.87e-3 to 2.12e-3
   depolarizing, 9, "503,000", on, 491, 167, 655, 1.30e-3, 1.21e-3 to 1.41e-3
   independent, 5, "87,000", off, 486, 524, "1,007", 1.16e-2, 1.09e-2 to 1.23e-2
   independent, 5, "87,000", on, 486, 810, "1,285", 1.48e-2, 1.40e-2 to 1.56e-2
   independent, 9, "518,500", off, 468, 532, "1,000", 1.93e-3, 1.81e-3 to 2.05e-3
   independent, 9, "518,500", on, 468, 890, "1,358", 2.62e-3, 2.48e-3 to 2.76e-3

Under depolarizing noise the rate with correlation is below the rate
without it at both distances with the intervals apart, so the target is
met. The X failures are the same shot for shot, because the X decode never
sees the marks, and the Z failures fall by 37% at distance 5 and 67% at
distance 9. On the same shots 312 failed only without correlation and 123
only with it at distance 5, and 428 and 82 at distance 9. Under
independent flips correlation raises the Z failures by 55% at distance 5
and 67% at distance 9, with the intervals apart the other way (18 against
296 and 67 against 425 shots failing under one setting only). This is the
cost of weight-0 edges that no X error backs, and the reason the field is
left off for such noise.

Every shot here is one final window, so the marks come from windows that
commit all their layers. The buffer-region rule is covered by the review
cases and the random runs of ``make test-model``, not by this study. The
run took 4 minutes 37 seconds with three threads (``MODEL_THREADS=3``), of
which distance 9 took 137 and 125 seconds.

``make accuracy-corr-export`` writes the first shots of the depolarizing
run (200 at distance 5 by default, ``CORR_EXPORT_SHOTS`` and
``CORR_EXPORT_DISTANCE``) to ``corr_shots_d5.txt`` in the model's build
folder. Each shot lists the raw X and Z stabilizers of its rounds in packet
order and the model's failures without and with correlation. A testbench
can instead draw the same shots itself with the sampler
(``NoiseRates::depolarizing(0.015, 0.01)``, one stream per block seeded by
``block_seed``) and compare its failure counts with
``kuf_model_run corr --distance 5 --shots N --data-ppm 15000
--measurement-ppm 10000 --target 0 --min-failures 0``, which counts exactly
the first ``N`` shots.

Leakage flags
-------------

A window's time erasures are one bit per tile and layer. At LOAD a set bit
erases the vertex's up edge, the time edge to the next layer or the open
time boundary of the newest layer of an open window, so the up full bit is
set and the vertex starts busy. The edge rule counts an erased up edge as
full at any time weight, from both of its ends. A bit where the up port is
off (the newest layer of a final window, or code capacity) has no edge to
erase and is dropped.

With LEAK on, each stream holds the data-qubit flags of its last accepted
round. They are cleared with the reference (after a final round, after a
dropped packet with the final mark, and at reset), and a dropped round
leaves them alone. A buffered round stores its erasure flags (with erasure
on) ORed with its own data-qubit flags and the held ones, and its
measure-qubit flags in tile order, the order of the events. The window
decode places the stored flags through the basis rotation whenever erasure
or LEAK is on, with the correlation marks ORed on top in the Z decode, and
takes the basis's measure-qubit flags as they are for the time erasures. A
layer's time erasures are zero in code-capacity mode and on the newest
layer of a final window. ``Model::leak_rounds()`` counts the buffered rounds
that carry any leakage flag. Like the other counts of the model it runs
from reset, and a testbench takes its value at CLR_COUNTERS as the base.

``make test-model`` checks the rule as follows.

.. csv-table::
   :header: Test, What it checks

   time erasures, "an erased time edge joins two layers at LOAD at time weight 1 and 7 where growth needs 1 and 2 steps without it, a flag on the newest layer of an open window roots the cluster at the boundary and its crossing edge is written back, flags on a final newest layer and in code capacity change nothing, bad sizes refused; 384 random windows with random weights and flags, with the up bits after LOAD against the flags"
   leakage set, "LEAK is in the format and the set, never refused, switches between runs, and the flag vectors must match it"
   held flags, "a flag erases its round and the next in both bases, ORed with erasure; cleared by a final round, a dropped final packet and reset, kept over overflow and framing drops"
   leakage time erasures, "X and Z measure flags at the events' tiles in their own basis only, on the newest layer of an open window, dropped on the newest layer of a final window and in code capacity"
   LEAK_ROUNDS, "a data flag and a measure flag on a final round count, erasure flags alone and drops do not, LEAK off counts nothing"
   leakage random, "48 runs at d = 3 to 9 with the leakage sampler, erasure, correlation and code capacity mixed: every window's images against the rule worked out from the packets, LEAK_ROUNDS, and all-zero flags decode as LEAK off"
   leakage example, "the example of the specification (section Leakage flags, a leaked qubit at distance 3) with and without flags"
   leakage noise, "with leakage the sampler's other draws are those without it, flag rates, both random Paulis uniform, flagged outcomes wrong half the time, a perfect final round"

The sampler takes ``NoiseRates::leak`` (``p_L``). A data qubit leaks in a
noisy round with probability ``p_L``, is flagged in that round and takes a
uniformly random Pauli (I, X, Y or Z) in it and another in the next round. A
measure qubit leaks with probability ``p_L``, is flagged, and its outcome is
a fair coin. The final round draws no leakage, but a data qubit that leaked
in the round before still takes its second Pauli there. All leakage comes
from a second generator seeded from the stream's seed, so every other draw
is the same with and without it. ``make accuracy`` gave the figures above
again (32 and 38 failures at distance 5, 1 and 3 at distance 9). The
weighted and correlated runs were compared with a binary built before the
sampler changed (commit cdd52be) on their first shots only (20,000 at distance 5 for the weighted
run, 5,000 depolarizing and 3,000 independent at distance 5 for the
correlated one), and their output was the same line for line but for the
times.

Accuracy with leakage
~~~~~~~~~~~~~~~~~~~~~

``make accuracy-leak`` decodes every shot twice, with LEAK off and on.
Shots are built as in ``make accuracy`` (``d`` noisy rounds and a perfect
final round, ``W = 2d``, basis "both", every weight 2, phenomenological
errors of 0.5% on data and measurements), with leakage of ``p_L = 0.5%`` on
data and measure qubits on top. The LEAK off decode takes the same rounds
with the flag sections dropped, so both decodes see the same physical
errors. A shot fails when either observable is wrong. Shots come in blocks
of 500 seeded as in the weighted run (seed 1), and each distance runs until
the decode with LEAK on, the one with fewer failures, reaches 100. The
intervals are 95% Wilson score intervals. The run below is from commit
d3914a6 with three threads (``MODEL_THREADS=3``), and the model and sampler
are unchanged since.

.. csv-table::
   :header: Distance, Shots, LEAK, X fails, Z fails, Failures, Shot failure rate, 95% interval

   5, "36,000", off, 123, 130, 252, 7.00e-3, 6.19e-3 to 7.92e-3
   5, "36,000", on, 52, 48, 100, 2.78e-3, 2.29e-3 to 3.38e-3
   9, "1,153,000", off, 568, 647, "1,215", 1.05e-3, 9.96e-4 to 1.12e-3
   9, "1,153,000", on, 53, 47, 100, 8.67e-5, 7.13e-5 to 1.06e-4

With the flags used the rate is below the rate without them at both
distances with the intervals apart, by a factor of 2.5 at distance 5 and 12
at distance 9, and with the flags the distance-9 rate is below the
distance-5 rate with the intervals apart, so the targets are met. On the
same shots 173 failed only with LEAK off and 21 only with LEAK on at
distance 5, and 1,147 and 32 at distance 9. Distance 5 took 4 seconds and
distance 9 about 7 minutes.

``make accuracy-leak-export`` writes the first shots of the distance-5 run
(200 by default, ``LEAK_EXPORT_SHOTS``) to ``leak_shots_d5.txt`` in the
model's build folder, for the harness to send through the block. Each shot
is a ``shot N`` line, then one line per round, the last one final:

``round X Z DATA MX MZ``

with the raw X and Z stabilizers, the data-qubit flags and the X and Z
measure-qubit flags, each a string of 0 and 1 in packet order. A ``failed
OFF ON`` line closes the shot with the model's failures with LEAK off and
on (bit 0 the X basis, bit 1 the Z basis). Lines starting with ``#`` are
comments. A testbench can instead draw the same shots with the sampler
(``NoiseRates::phenomenological(0.005, 0.005)`` with ``leak = 0.005``, one
stream per block seeded by ``block_seed``) and compare its failure counts
with ``kuf_model_run leak --distance 5 --shots N --target 0 --min-failures
0``, which counts exactly the first ``N`` shots.

Decode-cost estimate
--------------------

``make estimate`` streams phenomenological noise with ``p = 0.1%`` through
the model and converts each window's phases into cycles with a cost model
of the weighted RTL. The model decodes every window with the edge weights of
a WEIGHTS word (``--weights``, every weight 2 by default), so the growth
steps per weight come from its own decoding. At distance 17 a basis window
takes 1.7, 3.4 and 6.1 growth steps on average with every weight 2, 4 and 7.
These figures are the model's estimate. They never stand in for the RTL's
own figures, which come from the top-level harness.

The cost model below was fitted to the weighted RTL before the tile
redesign, whose decodes ran a separate ODD phase after every MERGE that left
an odd cluster, and whose peeling engine gathered boundary vertices with no
contact pass. The RTL now spreads the odd flag inside GROW and runs a
contact pass at the first boundary root of a window, and the table has not
been refitted to it, so ``make estimate`` still charges an ODD phase per
growth step and no contact pass. The latency figures of the README come
from the RTL runs, not from this estimate.

Each phase is given cycles from the counts the model records for it:

.. csv-table::
   :header: Step, Cycles

   LOAD, "command depth + 2 per layer (4 with erasure)"
   "every MERGE, ODD and GROW, and the PEEL command", "completion rule (command depth + pipeline depth + completion depth + max(completion depth, 2), 14 at full size) + the tail of the phase"
   GROW tail, "1 + 2 x the most odd vertex-layers of one tile"
   ODD tail, "1 + 5 per hop + 2 x the most odd vertex-layers of one tile"
   MERGE tail, "1.3 + 1.5 per hop + 10.2 x the most vertex-layers of one tile whose root changed + 1 per parity token + 3.9 x the most vertex-layers one tile grew in the GROW before"
   peeling engine, "21 + 11 per cluster + 9.1 per BFS list entry"
   window latency, "16 (ingest) + X decode + Z decode + 100 (output), as in the budget table of the architecture plan"

A hop is one link or time step on the longest path over full edges from a
root (from an odd root in ODD). The tree depths follow from the full-size
build, and the pipeline depth is read from ``rtl/include/kuf_defs.vh`` at
run time.

Release 1.0's table was derived from the phase budget of the architecture
plan, and no run that fitted it is recorded.
In the weighted tile GROW sends no message, and the MERGE after it sends
root and growth count on every neighbour port of every vertex that grew,
which is why the GROW tail has no hop and the MERGE tail counts the grown
vertex-layers.

Measuring the cost model
~~~~~~~~~~~~~~~~~~~~~~~~

We measured the tails on the RTL of commit 25fa971 (the RTL of the
weighted latency runs, unchanged since) with the array testbench, built as
for ``make test-array`` (10 x 4 x 12 array, trees three deep). A copy of
the testbench, which is not part of the project, printed the length of
every phase next to the model's counts for that phase. Its lengths equal
the gaps between commands that the unmodified testbench prints with
``+verbose`` less its read-back of every word, which we checked on all 387
phases of seed 1. The testbench issues the next command in the cycle the
completion rule ends. The sequencer registers its command first, so by its
RTL each of its phases is one cycle longer, and a tail is the testbench's
phase length less the completion rule, plus one.

The copy ran 12-layer windows at ``p = 0.3%`` with every weight 2, 4 and 7
(two seeds of 40 windows each per weight) and the testbench's own directed
and random windows at seeds 1 to 3 (153 windows with denser noise, erasures
and mixed weights). The GROW tail is exact on all 1,154 GROW phases. The ODD
tail is exact on every sparse window and 6 cycles off (rms) on the dense
ones. The MERGE tail is a least-squares fit over the 1,547 MERGE phases,
3.2 to 3.3 cycles off (rms) on the sparse windows of each weight and 14 on
the dense ones. On the distance-5 build (6 x 2 x 10, trees two deep), with
40 windows at ``p = 0.5%`` for each of the three weights, the same tails
put ODD and GROW within 3 cycles and MERGE within 2.6 to 3.3 cycles rms, so
only the completion rule depends on the tree depth.

The peeling engine was measured with a copy of its testbench in the budget
mode of ``make peel-budget`` (1,000 windows at ``d = 17``, 34 layers,
``p = 0.1%``, access round trip 10, min-tree depth 4). The fit is 6.4 cycles
off (rms) per window, where the rule of release 1.0 came out 52 cycles short
on average. With every weight 4 and every weight 7 the same windows took 3.5
and 6.2 growth steps on average instead of 1.7, and each was peeled in
exactly the cycles it took with every weight 2.

LOAD, the hand-over from the PEEL command to the engine and the token unit
of the window manager were not measured. LOAD keeps the rule of release
1.0, and the testbench accepts tokens on 70% of cycles at random, which is
not how the RTL's token path behaves.

Results
~~~~~~~

Results of ``make estimate`` (seed 1):

.. csv-table::
   :header: Case, Weights, Rounds, Basis windows, Growth steps p99, Decode p50 / p99 / max, Latency p50 / p99 / max, Worst X+Z pair, Cycles per window

   "d = 17, one stream, both bases", every 2, "2,000", 234, 2, "513 / 849 / 911", "1,144 / 1,564 / 1,748", "1,632", "9,775"
   "d = 9, four streams, both bases", every 2, "20,000", "17,776", 2, "195 / 428 / 741", "541 / 846 / 1,138", "1,022", "5,175"
   "d = 17, one stream, both bases", every 4, "2,000", 234, 4, "626 / 986 / 1,040", "1,351 / 1,829 / 2,001", "1,885", "9,775"
   "d = 17, one stream, both bases", every 7, "2,000", 234, 7, "806 / 1,185 / 1,230", "1,684 / 2,255 / 2,384", "2,268", "9,775"

Under the cost model the latency target (99th percentile below 2,000
cycles) and the throughput target (every pair of decodes within the rounds
that one window commits) are met with every weight 2. With every weight 7
the 99th percentile of the latency is above 2,000 cycles, so ``make
estimate`` reports that run as not met and exits with an error. Overflow is
not modelled, because the model has no buffer timing.

Check against the RTL
~~~~~~~~~~~~~~~~~~~~~

The top-level harness measured the RTL at distance 17 with every weight 4
and every weight 7 (2,000 rounds, ``p = 0.1%``, 117 windows of two bases).
The harness draws its own noise, so its windows differ from the model's and
only the distributions can be compared. The table sets the RTL's figures
beside the estimate at seed 1, the range over seeds 1 to 10 (2,000 rounds
each) and one run of 20,000 rounds (seed 11, 1,176 windows of two bases). The extra
seeds were run by hand with the binary of ``make model-run``
(``kuf_model_run estimate --distance 17 --rounds 2000 --weights 0x44444444
--seed 2`` and so on). For the RTL the longest decode is WORST_CYC.

.. csv-table::
   :header: Weights, Source, Latency p50 / p99 / max, Longest decode

   every 4, "RTL, ``make target-latency-d17-w4``", "1,401 / 1,803 / 1,805", 976
   every 4, "estimate, seed 1", "1,351 / 1,829 / 2,001", "1,040"
   every 4, "estimate, seeds 1 to 10", "1,329 to 1,446 / 1,817 to 2,009 / 1,845 to 2,219", "1,005 to 1,404"
   every 4, "estimate, 20,000 rounds", "1,392 / 1,881 / 2,254", "1,445"
   every 7, "RTL, ``make target-latency-d17-w7``", "1,792 / 2,215 / 2,234", "1,228"
   every 7, "estimate, seed 1", "1,684 / 2,255 / 2,384", "1,230"
   every 7, "estimate, seeds 1 to 10", "1,668 to 1,815 / 2,236 to 2,620 / 2,250 to 2,855", "1,200 to 1,851"
   every 7, "estimate, 20,000 rounds", "1,743 / 2,293 / 2,861", "1,876"

Both RTL medians fall inside the range of the ten seeds, and the median of
the long run is 0.6% (weight 4) and 2.7% (weight 7) below them. The
estimate runs high in the tail. Its 99th percentile over the long run is
4.3% and 3.5% above the RTL's, and every seed gives a 99th percentile and a
maximum above those of the RTL. The RTL's longest decode at weight 4 (976)
is below every seed's, and the one at weight 7 (1,228) lies inside their
range.

With every weight 2, ``make target-latency-d17`` on the weighted RTL (commit
25fa971) gave 1,169 / 1,605 / 1,668 and WORST_CYC 949. All four figures lie
inside the range of the estimate's ten seeds at every weight 2 (1,129 to
1,209, 1,539 to 1,762, 1,588 to 1,803 and 886 to 1,110).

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
