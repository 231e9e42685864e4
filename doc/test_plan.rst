Test plan
=========

Keelung-UF is verified against one C++ transaction-level reference model
(``dv/model/``), written from the specification by engineers who do not read
the RTL. Where the two disagree, the specification decides which is fixed.
Expected values always come from the model or from an independent
implementation inside a testbench, never from the design.

Every test is a make target listed in ``TEST_TARGETS``, so ``make test`` runs
them all. Tests are self-checking, run under Verilator with ``--assert`` and
the bound checkers, use fixed seeds and exit non-zero on any mismatch, checker
failure, missing file or cycle-watchdog expiry. A hang is a failure.

Unit tests
----------

.. csv-table::
   :header: Target, Unit, What it covers

   test-model, reference model, "hand-worked windows (a pair, lone defects next to each boundary, erasure, a measurement error on the commit line, every stabilizer firing) and thousands of random windows at every odd distance, W 2 to 34, both noise models, all bases, erasure on and off, with the model's own invariants, the model's mirrored constants compared with the shared definitions header, the header reader on the literal forms it takes and refuses, and the configuration epochs: an in-place set opening at the next first beat of any stream, replacing and cancelling a pending set, a write in the cycle of a first beat, the format switch held by a stream whose last round was dropped for overflow, both examples of the interface (the mode change while another stream drains, and EPOCH_FULL at d = 17 with W = 34), a dropped packet and an unused newest epoch freeing their entries, and entries freed out of order across streams"
   test-tile, vertex tile, "every phase on one tile or a few tiles against hand-derived states, link handshake"
   test-array-smoke, tile array, "3x3x4 and full array respond to commands and go quiet"
   test-array, tile array, "state after every phase compared with the model on random windows, chain merge 5-30-50, every stabilizer firing, lone boundary defects, random initial layer store with W below 34, every token root inside the loaded layers"
   test-array-slices3, tile array, "the same seeds as test-array with three retiming slices per link"
   test-array-d3, tile array, "the checks of test-array on the 4 x 1 x 6 array of a distance-3 build, whose trees and access selects are one register deep, link slices 0 and 3, with the completion rule's two quiet cycles that the odd flag needs there"
   test-array-sweep, tile array, "the full 18 x 8 x 34 array, link slices 0 and 3, seeds 11 and 12, the directed cases and eight random windows per seed at the odd distances 3 to 17 in turn; outside CI because of its two full-size model builds"
   test-peel, peeling engine, "pairs, chains, the 4-cycle 17-10-18-26 and ladders, boundary-rooted clusters, a cluster on both boundaries, one straddling the commit line, parallel boundary edges, a cluster wholly in the buffer region, random grown states, edge backpressure"
   test-commit, commit unit and output, "commit rule, masks through the basis rotation, frames, flips and observables, write-back toggles, first-of-run restart, output backpressure, one beat per cycle over every window with ``m_axis_tready`` held high"
   test-ingest, ingest and buffer, "every framing error, overflow with whole-round drops and finals inside them, back-to-back short runs, reset in mid-packet, the buffer slot schedule under full load with write-backs, each within the write-back bound; format switches between the row layouts in both directions and within each with rounds still buffered (d = 9 on four streams, 13, 17 with LEAK, 7, 5, 11, 9), the switching first beat held until the buffer is empty and taken in the cycle it may be, every round's rows read back unchanged before release, and the checker's ``a_row_not_live`` and ``c_layout_switch_wait``"
   test-csr, register block, "every register and field, every refused configuration, W1C and interrupt masking, the epoch table and format switch while another stream drains"
   test-wm, window manager, "window extents, final cut, stagger and due rounds per stream, LOAD held until write-back, round-robin service, and the phase sequence with the tree depths of the full array, a small array and the distance-3 build, against an odd flag that shows the opposite value until ``CMD_DEPTH + CPL_DEPTH + 3`` cycles after each command"

Two array targets break the PEEL rule of the specification (Decode) on
purpose and stay outside CI. ``make test-array-no-peel`` runs the random
cases without PEEL and stops at the array checker's rule.
``make test-array-no-peel-case`` builds the array with a copy of the checker
that lacks the rule. On the random initial layer store it decodes a lone
defect in one layer and then, with no PEEL, an empty window of 6 layers
configured with its LOAD, and after a second lone defect an empty window of
12 layers configured four cycles ahead of its LOAD. Both deep windows fail
with tokens for roots outside their loaded layers. This is the known issue,
and the case will pass once the tile no longer depends on the order.

Each seed and slice count of test-array-sweep is a target of its own
(``array-sweep-full_s0-11`` and so on), so ``make -j4 test-array-sweep``
runs the four side by side. All four runs passed on the design as of this
revision, each with its 18 cases (ten directed, eight random) and no
mismatch. On the shared machine the runs took 24 and 15 minutes (slices 0,
seeds 11 and 12) and 8 minutes each (slices 3, both seeds, at a lower load),
after model builds of 38 minutes (slices 0) and 31 minutes (slices 3) of two
cores. These first runs were made as the four targets on their own, so that
the slices-3 model could be built while the slices-0 runs went on. With both
models built, ``make -j4 test-array-sweep`` then ran the four side by side
in 9 minutes 48 seconds and passed. Every run prints a note that some busy
and far visited values after GROW differ from the model's both-ends rule,
which the specification no longer requires, and that every other field
matched.

Top-level tests
---------------

The top-level harness (``dv/harness/``) drives ``kuf_top`` through its ports
only. It samples data errors, measurement errors and erasures on fixed seeds,
keeps a true error state per stream, packs rounds into packets, and drives
``s_axis`` with random gaps and ``m_axis_tready`` with random backpressure.
It feeds the same rounds, drops and configuration writes to the model, and
compares every output record (mask, flip, observable, sequence number,
distance), the frames and observables read back over AXI4-Lite, the counters
and STAGGER with the model bit for bit. For every committed window it checks
that the committed corrections match the committed detection events (in the
model's window decoder, which decodes exactly the windows the block decodes).
It measures the latency of every window, from the last input beat of the
window's last round to the last output beat of its last record, and reports
percentiles. A cycle watchdog fails any test that makes no output progress
for too long.

The model sees the events in the order and at the cycles that the interface
gives for configuration epochs (section "Configuration epochs"). A packet
takes its epoch in the cycle its first beat is accepted, and its round is
handed to the model at its TLAST beat, or dropped there. A CONFIG write
reaches the model in its cycle ``T``, after a first beat accepted in the
same cycle, and a record counts as sent for it three cycles after its last
beat. Every read of CONFIG, ACTIVE and STATUS (PENDING, BAD_CONFIG and
EPOCH_FULL) is compared with the model as it stood when the read address was
accepted, and the harness reads all three after every CONFIG write, so the
outcome of each write is checked. Nothing the harness expects follows from
the time the block takes to decode.

A dropped packet frees its epoch for a CONFIG write that takes effect in the
cycle after its TLAST or later, as the interface gives, and the model sees a
write before a TLAST of the same cycle. Two outcomes remain that the harness
cannot place, and it fails a case that depends on them rather than pick one
reading. A CONFIG write that needs an epoch entry fails the case when a
packet whose fate the case has not yet read from DROP_OVF decides whether an
entry is free. A dropped final packet ends the next window formed after it,
so the case fails when the model's newest window of that stream ends on the
marked round and the last record of the window before it had not left before
the drop.

Each test reads its case file from ``dv/tests/cases/`` (configuration, noise,
seeds and the sequence of steps). A test in CI must finish in under a
minute.

.. csv-table::
   :header: Target, Case files, What it covers

   test-top-smoke, smoke.txt, "register reset values, distance 3 and 5, one stream, basis both, a few windows and a final window"
   test-top-dist-small, "dist_03.txt, dist_05.txt, dist_07.txt, dist_09.txt", "one stream at distance 3, 5, 7 and 9: both bases with W 6 and then W 2, basis X code-capacity with erasure, basis Z with erasure and W 8, both bases code-capacity with logical output"
   test-top-dist-large, "dist_11.txt, dist_13.txt, dist_15.txt, dist_17.txt", "one stream at distance 11, 13, 15 and 17: basis X phenomenological, basis Z code-capacity with erasure, both bases with erasure, both bases at the reset configuration (W 34)"
   test-top-traffic, traffic.txt, "four streams at distance 9 with erasure, then logical output with staggered starts, then three streams at distance 5 in code-capacity mode, with input gaps (p = 0.3) and output backpressure (p = 0.4)"
   test-top-reset, reset.txt, "reset in mid-decode and in mid-packet, an AXI4-Lite read and a packet in the first cycle after each reset, then new runs compared with a fresh model and WORST_CYC against the decodes since the last reset"
   test-top-config, config.txt, "every refused configuration (distance 0, 1, 4, 18 and 19, window 0, 1, 33, 35 and 36, basis 3, two and four streams above distance 9, a refused write while a set is pending), the interrupt mask and W1C, a short and a long packet, TID 2 and 3 with two streams, a short final packet that ends a run once the windows before it have left"
   test-top-corners, corners.txt, "a round in which every stabilizer fires, clusters on both boundaries (distance 3 at p = 0.12), measurement errors across the commit line, lone errors at the four corners and on every boundary of a distance-7 code, Z errors for the X graph and X errors for the Z graph"
   test-top-overflow, "overflow.txt, endmark.txt", "output held until ingest overflows, seven more rounds with finals among them dropped, then released, each round classified through DROP_OVF; a short final packet while windows of the stream wait behind a held output"
   test-top-review-writeback, review_writeback.txt, "second review case 12"
   test-top-review-config, review_config.txt, "second review case 13 and a mode change while another stream drains"
   test-top-review-stagger, review_stagger.txt, "second review case 14"
   test-top-review-frames, review_frames.txt, "second review case 15"
   test-top-writeback-full-rate, writeback_full_rate.txt, "back-to-back packets on four streams at distance 9 with erasure while windows load and commit (mask, then logical output, then output backpressure p = 0.4), then one stream at distance 11 without erasure, whose rows want every ingest cycle; the buffer checker asserts the write-back bound on every write-back"
   test-top-d5-dist, "dist_03.txt, dist_05.txt, overflow.txt", "the harness built at distance 5 with W = 10 (16 round slots per stream), rounds spaced 575 cycles apart"
   test-top-d3-dist, dist_03.txt, "the harness built at distance 3 with W = 6 (one-level trees, 16 round slots per stream), rounds spaced 575 cycles apart"
   test-top-d5-epoch-random, "epoch_random_1.txt to epoch_random_12.txt", "generated by ``dv/tests/gen_epoch_random.py --seed 1 --count 12`` for the distance-5 build: one or two streams at distance 3 or 5, W 2 to 10, ROUND_PERIOD from 1 to 65535, in-place writes of W, basis, noise model and output format between runs, sets replaced or cancelled before they open, writes at a first beat and inside a packet, bursts of writes one packet apart that reach EPOCH_FULL (some behind a held output), and format switches after every run has ended or pending while one is open"
   test-top-d5-limit, build_limit.txt, "on the distance-5 build, distance 7 and W = 12 refused with BAD_CONFIG and the old configuration kept"
   test-top-epoch-full, epoch_full.txt, "d = 17, W = 34, one stream: a new W written after each of the first four packets, so rounds 0 to 3 open epochs 0 to 3 and the fourth write is refused with EPOCH_FULL, with CONFIG, ACTIVE and PENDING unchanged; a set equal to ACTIVE and a format change still accepted; 36 more packets with no input stall of 32 cycles; the same W accepted once every record has left"
   test-top-epoch-timing, epoch_timing.txt, "d = 5, W = 2, so every round starts a window that shows its epoch: a write taking effect in the cycle of a first beat (that packet opens the set pending before, and the write is checked against it, including a write equal to ACTIVE before the opening), and writes landing between a first beat and its TLAST (the packet's later beats wait until the write has taken effect)"
   test-top-epoch-held, epoch_held.txt, "d = 5, basis X, one stream, output held while 24 rounds of W = 10 and then 20 of W = 2 arrive (measurement errors p = 0.08, so windows toggle their first buffer layer), then released; write-back cover point and the residual check required"
   test-top-epoch-drain, epoch_drain.txt, "the interface's example: two streams at d = 9, W = 18, basis both, no stagger on stream 0 (ROUND_PERIOD 65535); stream 1 sends its final round and drains under epoch 0 while stream 0 gets W = 10 after round 40 and basis X after round 44, so its window 36 to 53 is decoded as W = 18 in both bases and the next ones as W = 10 in basis X; rounds 300 cycles apart, so that stream 0's 64 round slots never fill"
   test-top-soak-inplace, soak_inplace.txt, "one d = 5 run whose W (34, 4, 8, 2, 12, then 6 and 10 in the next run), basis, noise model and output format change in place 200 cycles after its last round, while its earlier windows may still wait; the first window (W = 34 less the stagger) holds epochs 1 to 4 until round 24, so the code-capacity, W = 2 and W = 12 sets are refused with EPOCH_FULL"
   test-top-streams-modes-short, streams_modes_short.txt, "a shorter form of soak_streams_modes.txt: four streams at d = 9 with run starts 0, 2, 5 and 7 rounds apart, input gaps (p = 0.15) and backpressure (p = 0.3), in-place changes of basis, W (10, 6, 4), noise model and output format written 200 cycles after the last round while other streams drain"
   test-top-layout-switch, "layout_d11_to_d9.txt, layout_d9x2_to_d11.txt, layout_d15_to_d5.txt, layout_same.txt", "a format switch between d = 9 or below and d = 11 or above whose first packet is offered right after the CONFIG write, while the rounds of the old format are still buffered (specification, Configuration, and interface, Configuration epochs): one stream from a final d = 11, W = 22 window of 12 rounds to d = 9; streams 0 and 1 at d = 9, W = 18 with 16 and 8 rounds behind a held output to d = 11 on stream 0, the output released 3,000 cycles after the write; a final d = 15, W = 30 window of 16 rounds to d = 5. Every record bit-exact and ``layout_switch_owed`` required. layout_same.txt switches within one range behind a held output (d = 11 to 13, then d = 9 to 7 on two streams), and each switching packet must wait less than 64 cycles. In every case, the harness checks the first beat of each switch between the layouts against the hold of the interface (Configuration epochs). By the time it is taken, every window of the earlier rounds must have ended its decode (end cycle D from the decode probe). It must be taken no earlier than D + 5 and no later than D + 12, or the cycle it was offered if later, and no later than 8 cycles after the last beat of their last record, if that has left. A beat offered with no round buffered must be taken at once. A beat counts as offered from the cycle after its CONFIG write at the earliest. When the model has every epoch in use at the latest cycle, the upper bound belongs to the epoch rule and the switch is counted apart. Each switch is logged with its cycles, and the case ends with the count"
   test-top-weights-diagonal, weights_diagonal.txt, "unequal diagonal weights in each basis, bit-exact against the model, which assigns every edge its class by physical orientation (design review case 19)"
   test-top-weights-staging, weights_staging.txt, "CONFIG and WEIGHTS writes with packets between them, every window's basis and weights checked against the model (design review case 20)"
   test-top-weights-extremes, weights_extremes.txt, "every weight 1, then every weight 7"
   test-top-weights-boundary, weights_boundary.txt, "clusters that touch both boundaries and straddle the commit line under unequal weights"
   test-top-weights-epoch, weights_epoch.txt, "a window whose basis or weights change in mid-run under the epoch rule"
   test-top-weights-random, "weights_random_*.txt", "generated by ``dv/tests/gen_weights_random.py``: random weights 1 to 7 per class at every distance, both bases, both noise models, erasure on and off"
   test-top-weights-boundary-extremes, weights_boundary_extremes.txt, "d = 5: one class at weight 1 and the others at 7 on clusters that reach both boundaries and cross the commit line"
   test-top-weights-extremes-erasure, weights_extremes_erasure.txt, "d = 5: weights 1 and 7 mixed in each basis with phenomenological noise and erasure"
   test-top-weights-write-order, weights_write_order.txt, "d = 5: CONFIG and WEIGHTS in every order around packets and first beats, with and without a format change, each window's settings checked at its LOAD"
   test-top-weights-overflow, weights_overflow.txt, "d = 5: weights-only sets behind a held output until EPOCH_FULL, then rounds dropped for overflow"
   test-top-d5-weights-mixed, "weights_mixed_03.txt, weights_mixed_05.txt, weights_streams_03.txt, weights_streams_05.txt", "generated: weights (1 and 7, or 1 to 7) and basis changed inside runs at every write timing the harness offers, on one stream and on two"
   test-top-d3-weights, weights_d3_03.txt, "generated: random weights and mid-run changes on the distance-3 build, whose trees are one level deep"
   test-top-weights-offset, "weights_offset_pair.txt, weights_offset_config.txt, weights_offset_same.txt, weights_offset_bad.txt, weights_offset_stall.txt", "generated by ``dv/tests/gen_weights_offset.py --seed 1 --distance 5``, W = 2: writes taking effect at every offset from 4 cycles before a first beat is accepted to 4 after its TLAST, anchors on streams 0 and 1: WEIGHTS with CONFIG behind it while a set waits, a lone CONFIG with new weights (three-beat packets with erasure, so an offset falls between beats), a CONFIG equal to the newest epoch with and without a waiting set, refused writes (a bad word, or a valid word over bad staged weights) while a set waits, and CONFIG around a format switch whose first beat waits 3 or 4 cycles; every window's basis and weights checked at its LOAD"
   test-top-d3-weights-offset, "weights_offset_*_03.txt", "the same sweeps on the distance-3 build (``--distance 3``)"
   test-top-d3-reset-short, "review_tile_reset_response.txt, review_tile_reset_link.txt", "d = 3 build: a reset of one cycle while the peeling engine reads the array (no access response may follow it), and one while tiles exchange MERGE messages (the handshake checks skip the first sample after reset); new runs compared with a fresh model"
   test-top-d5-reset-timer, review_ctl_reset_timer.txt, "d = 5 build: ROUND_PERIOD 1, then a reset of one cycle; the round timer restarts from the reset period, and every STAGGER value follows the shared round count from reset"
   test-top-d3-review-tile, "review_tile_time.txt, review_tile_erasure.txt", "d = 3 build: time weight 1 against boundary 7 and the reverse, odd time weights, two-layer windows whose newest layer meets the open time boundary, erased edges under weights 1 and 7 on the first and newest layers"
   test-top-d5-review-switch, review_ctl_switch_write.txt, "d = 5 build: a CONFIG write in the cycle of a format switch's first beat (it waits for the next switch), a write equal to the newest epoch at the switch, and WEIGHTS at a switch's first beat (only staged)"
   test-top-d5-drops, "epoch_drop_framing.txt, epoch_drop_overflow.txt, busy_dropped.txt", "d = 5 build, output held so that three epochs stay in use: a CONFIG write that needs an epoch entry takes effect in the TLAST cycle of a packet dropped for framing (three beats, and two beats on a stream above the count) and of a round dropped for overflow, each the only round of the newest epoch, and is refused with EPOCH_FULL, while the same write in the cycle after is accepted and pending; the accepted sets then open and are decoded bit-exact. STATUS read around packets dropped for framing (long, short, and on streams above the count) with the read address accepted in the first beat's cycle (BUSY low), while a later beat is held back and in the TLAST cycle (BUSY high), and in the cycle after TLAST (BUSY low)"
   test-top-d3-drops, "epoch_drop_framing.txt, epoch_drop_overflow.txt, busy_dropped.txt", "the same cases on the distance-3 build at distance 3, W 6 and below"
   test-top-slices3-corners, corners.txt, "the corner cases with three retiming slices per link, same seed as test-top-corners"
   test-top-slices3, "the case files of the full-size targets", "every case of the targets in this table that run on the full-size build, each with its own seed, in a run folder of its own, with three retiming slices per link; outside CI because it needs a second full-size model build"
   test-top-target-d17, target_d17_short.txt, "200 rounds of the distance-17 target run with the same pacing, noise and latency limit"
   test-top-overflow-d17, overflow_d17.txt, "output held until ingest overflows at d = 17, W = 34, basis both, seven more rounds with finals among them, then released; interrupt and OVERFLOW checked, records bit-exact after the release"
   test-top-overflow-d9x4, overflow_d9x4.txt, "the same on four streams at d = 9, W = 18, basis both, until every stream has dropped rounds, five more per stream with finals among them"
   test-top-soak, soak_streams_modes.txt, "four streams at d = 9 with run starts 0, 2, 5 and 7 rounds apart, input gaps (p = 0.15) and backpressure (p = 0.3), and in-place changes of basis, W, noise model and output format written 200 cycles after the last round, while earlier windows of the streams may still wait"
   test-top-soak, soak_streams_drained.txt, "the same stimulus on another seed, with every change written after a check step has waited for every record"
   test-top-soak, soak_inplace.txt, "as in test-top-soak-inplace"
   test-top-soak, soak_inplace_drained.txt, "the same changes on another seed, each written after a check step has waited for every record"
   test-top-soak, soak_distances.txt, "every distance from 3 to 17 in turn with W 34, 4, 2, 30, 12, 6, 34 and 2, a format switch before each, every basis, code-capacity and erasure mixed, noise of 0.5% to 3%"
   test-top-soak, soak_heavy.txt, "noise of 2.5% to 3% at d = 7, 9, 5 and 11 with W 10, 6, 2 and 22, erasure, all-fire rounds (one on a fresh reference), output backpressure (p = 0.2)"
   test-top-soak, soak_reset.txt, "resets in mid-decode on three streams, behind a held output on two and in mid-packet on four, each followed by a new configuration, input gaps and backpressure, and runs compared with a fresh model"
   test-top-soak, soak_counters.txt, "CLR_COUNTERS after drained traffic, a long packet, an overflow with finals among the dropped rounds, ROUND_PERIOD 60 and then 0, a short final packet on a stream with no open run, and four streams at d = 3 with logical output; counters, WORST_CYC and WORST_WIN checked from each clear on"

Every case also checks that ``s_axis_tready``, ``m_axis_tvalid``, the
AXI4-Lite ready and valid outputs and ``irq`` stay low from the second cycle
of every reset while transfers are offered, that no write response or read
data arrives unasked, and, for every run that ends with a final round and no
drop inside it, that the accumulated masks leave the true error of the run
without syndrome (the residual check). The check runs in each basis in which
every round of the run has a mask record, so a run whose basis or output
format changes inside it is checked in the bases it keeps throughout, and
each check counts as the ``residual`` cover point.

Edge weights
~~~~~~~~~~~~

The weighted decoder is checked at three levels. The ``test-top-weights``
cases above run weighted windows through the block and compare them bit for
bit with the model, which takes every edge's class from its physical
orientation rather than from the array's swap for Z windows. On every build
with the probe the harness also checks the basis and the four class weights
that each window is loaded with (``cfg_basis`` and ``cfg_weights`` at its
LOAD, see "Decode length") against the window the model decodes.

``make model-compare-release`` builds the reference model of release 1.0
from the repository's history (commit 22f9b02) beside the current one, runs
both with every weight 2 on the same windows, and compares corrections,
records and counters bit for bit. It is the check that every weight 2 is the
unweighted decoder. ``make model-weights`` runs the Murphi model of the
weighted tile protocol (``model/murphi/tile_weights.m``), which the tile
models document describes with the other tile models.

The ``test-top-weights`` targets and the weighted targets of the small
builds are written for CI and its one-minute limit. ``make target-latency-d17-w4`` and ``make target-latency-d17-w7`` are
target runs (see "Targets") and stay outside CI. ``make model-weights``
stays outside CI like the other Murphi models, and ``make
model-compare-release`` stays outside because it needs the repository's
history. Their results are in the README with the commits they ran on.

Status
~~~~~~

Every target of the table above that CI runs passed through ``.ci/run`` on a
clean clone of commit a2aea3f, the RTL of release 1.1, and printed the same
cycle counts, latency lines and WORST_CYC as the CI run of commit 5477143
(design RTL of commit 25fa971) in each of the 71 array and top-level runs
that both made. The paragraphs below record the first runs of the epoch
rule.

The targets of the table above were first run on the RTL of commit 8ccc19a,
the first with the epoch rule in the register block, ingest, window manager,
commit unit and output. Each case file ran on its own with the CI build of
the harness, up to seven side by side, on the shared machine at a load
average near 30, so the wall times below are several times those of an idle
machine (about 1,000 cycles a second). Every case of the targets above on
the main full-size build and on the distance-5 and distance-3 builds passed
except the first form of epoch_drain.txt, which sent its rounds back to back
(see below). The design RTL has not changed since commit 42583b1, and the
later runs below are on that RTL.

.. csv-table::
   :header: Case, Cycles, Records, Result, Wall time

   epoch_full.txt, "10,696", 140, passed, 124 s
   epoch_timing.txt, "8,467", 23, passed, 95 s
   epoch_held.txt, "12,019", 44, passed, 127 s
   epoch_drain.txt (rounds 300 cycles apart), "21,994", 158, passed, 29 s
   soak_inplace.txt, "13,364", 92, passed, 140 s
   streams_modes_short.txt, "19,704", 158, passed, 201 s
   config.txt, "8,559", 90, passed, 101 s
   reset.txt, "35,161", 116, passed, 161 s
   traffic.txt, "37,667", 710, passed, 381 s
   writeback_full_rate.txt, "133,171", "1,400", passed, "1,100 s"
   target_d17_short.txt, "117,559", 400, passed, "1,078 s"
   overflow_d9x4.txt, "92,625", 752, passed, 851 s

The five new CI targets then ran through make on the same build (``make -j3
test-top-epoch-full test-top-epoch-timing test-top-epoch-held
test-top-soak-inplace test-top-streams-modes-short``), and each passed in 30
to 43 seconds at a load average near 40.

The other full-size cases (smoke, the eight distance cases, corners,
overflow, endmark, the four review cases, overflow_d17 and cov_endmark_idle)
passed in 4,015 to 30,856 cycles, and the distance-5 and distance-3 builds
passed dist_03.txt, dist_05.txt, overflow.txt and build_limit.txt. The three
longest CI cases (writeback_full_rate.txt, target_d17_short.txt and
overflow_d9x4.txt) take more than a minute at 1,000 cycles a second.

The first form of epoch_drain.txt sent all 71 rounds of stream 0 back to
back, two cycles apart, and failed with the watchdog after stream 0's round
63. That was the case, not the block. A stream holds 64 rounds at full size,
so the block dropped rounds 64 to 70 for overflow, as specified, and the
final mark of the dropped round 70 then ended the run at round 63, the
newest buffered round. The window at round 55 was formed after the mark
arrived, so it was decoded as a final window of nine rounds, and the records
of rounds 64 to 70 that the model expected never came. A trace of the window
manager's window choices on a copy of the tree showed the mark and the
final window. The harness does not model overflow timing, so the case now
spaces its rounds 300 cycles apart and passes, and it runs in CI. The
watchdog message now also reads DROP_OVF and names the dropped rounds when
there are any, because an overflow the case did not plan for otherwise shows
up only as missing or wrong records.

test-top-d5-epoch-random ran its twelve cases in 26 seconds, each passing in
1 to 3 seconds. The generator was also run on seeds 2 to 80 (about 950
cases) on the distance-5 build, outside CI. Every failure there was traced
to the stimulus, either rounds that overflowed the 16 round slots (DROP_OVF
read 1 to 3) or a format switch left waiting for a free epoch entry behind a
held output, which the specification requires, and the generator now avoids
both. Without ``stagger_rule`` the harness takes each stream's stagger from
the STAGGER register, so only the cases at ROUND_PERIOD 65535 check the
stagger against the rule.

Three existing cases changed with the epoch rule and the new harness, and
none of their records was edited. soak_inplace.txt and
soak_inplace_drained.txt no longer require the ``codecap`` cover point,
because their first window holds epochs 1 to 4 until round 24, so the
code-capacity set is refused with EPOCH_FULL, and they require
``epoch_full`` instead. config.txt waits 3,000 cycles before its short
final packet, because the window that mark ended depended on decode time.
reset.txt and soak_reset.txt wait 200 and 300 cycles before their first
reset. The old harness handed rounds to the model when it queued them, and
the reset came before most of those packets had left, so the decode that
these resets were meant to cut had only happened in the model.

Before the epoch rule, ``make test-top-slices3 JOBS=3`` ran the 23 case
files that the full-size targets had then on the three-slice build, and
every case passed with the bound checkers on, in 33 minutes on the shared
machine. The target stays out of CI because its second full-size model
build takes about eleven minutes of two cores on an idle machine, as does
the main one. CI runs corners.txt on the same build
(test-top-slices3-corners), which passed on the RTL of commit 8ccc19a in
26,261 cycles.

Before the epoch rule, the harness was also checked to fail when the model
is fed one wrong stabilizer bit. The optimised build of the harness (``make
harness-fast``) was not run with the epoch rule, so the target runs below
are those of the RTL before it. The unit targets are owned by their units
and their state is not recorded here.

The layout-switch cases (test-top-layout-switch) were run with the harness
and cases of commit 75240f0, once with the ingest unit of commit 4b066e0,
before the switch waited for an empty buffer, and once as committed. With
the old ingest, layout_d11_to_d9.txt, layout_d9x2_to_d11.txt and
layout_d15_to_d5.txt each fail at the first beat of the switch, which is
taken in the cycle it is offered while the windows of the earlier rounds
have not been decoded, and layout_same.txt passes. On a copy of the harness
outside the tree, with that check and the bound checkers turned off, the
three fail as the old ingest itself fails: layout_d11_to_d9.txt stops on
the watchdog after 200,000 cycles with none of its 36 records, and the
other two each get an X mask that differs from the model's. With the bound
checkers on and the hold check off, each stops first on the ingest
checker's ``a_row_not_live``. In CI only the hold check is reached. As
committed, all four pass: the switching packets of the first three are
taken exactly 5 cycles after the last decode of the earlier rounds, after
waits of 1,895, 5,521 and 3,210 cycles.

All 140 top-level case runs of the CI targets (51 full-size, 66
distance-5, 22 distance-3 and the three-slice corner case) were run with
``+trace`` on commit 4b066e0 and on commit 98d91a3, which differ in the
ingest unit alone, and gave byte-identical logs, 11,060 first beats,
19,147 records and 1,310 CONFIG writes at the same cycles.

Soak
~~~~

``make test-top-soak`` runs the eight ``soak_*`` cases on the CI build of
the harness. It stays outside CI because it takes about 400,000 cycles in
all. CI runs soak_inplace.txt itself (test-top-soak-inplace) and
streams_modes_short.txt, a shorter form of soak_streams_modes.txt
(test-top-streams-modes-short).

.. csv-table::
   :header: Case, Cycles, Records, Windows, Result

   soak_counters.txt, "55,741", 406, 86, passed
   soak_distances.txt, "46,480", 336, 85, passed
   soak_heavy.txt, "68,325", 265, 81, passed
   soak_inplace.txt, "13,364", 92, 24, passed
   soak_inplace_drained.txt, "21,580", 116, 32, passed
   soak_reset.txt, "21,508", 153, 62, passed
   soak_streams_drained.txt, "95,349", 466, 68, passed
   soak_streams_modes.txt, "77,944", 466, 65, passed

The figures come from runs of each case on its own with the CI build at
commit 8ccc19a, as in the status above, not from one run of the target. In
soak_inplace.txt the fourth, fifth and sixth in-place writes are refused
with EPOCH_FULL, because the rounds of the first window's four epochs are
all still buffered. In soak_inplace_drained.txt, whose writes each wait for
every record, only the fourth is refused for the same reason, and the later
sets take effect, so the code-capacity set reaches no window in either case.

Case files
~~~~~~~~~~

A case file is a list of steps, one per line, each a name followed by
``key=value`` arguments, with ``#`` starting a comment. Steps run in order on
one fresh instance of the block, and after the last step the harness waits
for every expected record.

.. csv-table::
   :header: Step, Arguments, Action

   seed, value, "seed of the noise, gaps, backpressure and the random initial state"
   cover, names, cover points that must be hit by the end of the case
   config, "dist, win, basis (x, z, both), codecap, erasure, corr, leak, streams, logical, expect, at", "writes CONFIG with the named fields changed from its last accepted set, once the input is idle, and reads STATUS, CONFIG and ACTIVE against the model; ``expect`` (accepted, epoch_full, bad_config) names the outcome the case is built for, and a refused write must leave all three as they were. With ``at=first_beat`` the write runs beside the following steps and takes effect in the cycle the next first beat is accepted, and with ``at=inside`` it starts once that first beat is accepted and the packet's later beats wait until it has taken effect. With ``at=offset offset=K`` it takes effect K cycles (K may be negative) after the first beat of packet ``anchor`` (1, the next) is accepted; a write before that beat is aimed from the beats queued ahead of it and ``stall`` (the cycles the beat is expected to wait, ``auto`` for the wait of the previous anchor, or ``auto2`` for the one before it), and ``exact=0`` counts a missed offset instead of failing. ``at=behind`` starts the write as soon as the write before it has its response, and ``value`` writes a raw word instead of fields"
   check_config, none, "waits for a write started with ``at`` and reads STATUS, CONFIG and ACTIVE against the model"
   clear_status, value, "once the input is idle, writes STATUS with ones to clear BAD_CONFIG and EPOCH_FULL, or the bits of ``value``"
   weights, "value, ppm, x, z, expect, at", "writes WEIGHTS once the input is idle and reads it back, either a raw ``value`` or the weights that the interface's example rule gives for four class probabilities in ppm (``ppm`` for both bases, or ``x`` and ``z``); ``expect`` checks the word, and ``at`` times the write as for ``config``"
   check_weights, value, "reads WEIGHTS against the model and, with ``value``, against that word"
   input_stall, below, "waits for the input to be idle and fails when ``s_axis_tready`` stayed low against a beat for ``below`` cycles or more since the last such step"
   bad_config, value, "writes a raw CONFIG value and checks that it is refused and changes nothing"
   period, cycles, "writes ROUND_PERIOD, checks the read-back and passes it to the model; a 0 is kept in the register and counted as 1 by the stagger rule and the model"
   noise, "data, meas, erase, independent, px, py, pz, leak", "probabilities per qubit or stabilizer and round; a data error is a random Pauli, or with ``independent=1`` an X and a Z error drawn apart, each with probability ``data``, or with ``px``, ``py`` and ``pz`` an X, Y or Z error from one draw per qubit; the final round of a run has no measurement error. With LEAK on, ``leak`` is p_L: a data qubit that leaks is flagged and takes a random Pauli (I, X, Y or Z) in that round and another in the next, and a measure qubit that leaks is flagged and gives a random outcome, never in the final round"
   gaps / backpressure, p, "probability of an input gap or of ``m_axis_tready`` low in a cycle"
   run, "streams, starts, rounds, final, spacing, allfire, first_cycle_read", "sends rounds round robin over the streams, each stream starting at its slot, optionally spaced in cycles, with one all-fire round"
   run (paced), "streams, rounds, final, pace, starts, offsets, progress, no_logical", "with ``pace`` set, every stream sends one round per ``pace`` cycles from its own start, ``starts`` slots of ``pace`` plus ``offsets`` cycles after the step begins; ``progress`` prints a line every so many rounds"
   error, "stream, pauli (x, y, z), qubit, where, layer", "injects a data error before the stream's next round (a Y flips the qubit in both bases); ``where`` (commit or buffer) and ``layer`` check that the round lands there in its first window"
   erase, "stream, qubit", sets one erasure flag in the stream's next round
   leak, "stream, data, x, z, flip, pad, where, layer", "sets leakage flags in the stream's next round: data-qubit flags at the physical qubits of ``data``, and measure-qubit flags at the X and Z stabilizers of ``x`` and ``z`` in packet order (``all`` for every one); ``flip=1`` also flips the outcome of each flagged stabilizer, ``pad=1`` sets every bit past the code in the three flag sections, and ``where`` and ``layer`` place the round as for ``error``"
   flip, "stream, x, z", "flips the outcomes of the listed X and Z stabilizers in the stream's next round, a measurement error without a flag"
   expect_frame, "pauli, qubits", "after ``check``, compares the frame built from the records with the named physical qubits"
   overflow, "stream or streams, extra, final_every, limit", "unmasks OVERFLOW, holds the output, sends rounds round robin over the streams until every one has dropped a round, then ``extra`` more per stream with finals among them, each round classified by DROP_OVF; checks OVERFLOW and ``irq``, releases, waits for every record and clears the flag"
   bad_packet, "stream, kind (short, long, stream), final", "sends a packet that must be dropped for framing"
   bad_packet (timed), "tlast, busy (first, inside, last, after)", "``tlast`` requires the TLAST beat ``tlast`` cycles after the first beat, for a write placed from that beat. ``busy`` reads STATUS with the read address accepted in the first beat's cycle (BUSY low), in a later cycle while the next beat is held back (high), in the TLAST cycle (high) or in the cycle after it (low); a read before the packet must find BUSY low. DROP_FRAME is compared with the model's count rather than read before the packet, so the packet may anchor a placed write"
   fill, "stream, limit", "with the output held, sends rounds of a run under way, each classified by DROP_OVF, until one is dropped for overflow"
   overflow_round, "stream, final, tlast", "sends one round that the case expects to be dropped for overflow, hands it to the model as a drop at its TLAST and fails unless DROP_OVF and OVERFLOW show the drop"
   expect_status, "overflow, framing, bad_config, epoch_full, pending, busy", "once the input is idle, reads STATUS and checks each named bit against 0 or 1"
   partial, "stream, beats", sends the opening beats of a packet only
   reset, "cycles, after (z_load, x_end), delay", "resets the block in mid-traffic and restarts the model; with ``after`` the reset comes ``delay`` cycles after the probe sees the next Z LOAD command or the end of an X decode"
   hold / release / idle, "cycles, after", "output hold and plain waiting; ``release after=N`` releases the output N cycles later while the following steps run"
   irq, none, "interrupt masking and W1C"
   check, none, "waits for every record, then compares frames, observables, counters, ACTIVE and PENDING"
   clear_counters, none, "waits for every record, writes CTRL.CLR_COUNTERS, checks that the five counters, WORST_CYC, WORST_WIN, CTRL and, in a case that has turned LEAK on, LEAK_ROUNDS read 0, and counts the model's totals from there on"
   check_regs, none, reset values of the registers
   expect_pending / expect_observables, value, direct register checks
   stagger_rule, none, "checks every STAGGER value against the shared round count"
   latency, p99_under, "waits for every record, prints the window latency percentiles, DROP_OVF and the decode-length check; with ``p99_under`` it also prints the latency by part and fails unless every window was measured and the 99th percentile is below the limit"
   accuracy, "p, shots, seed, minutes, progress, weights, data_ppm, meas_ppm, block, chunk", "sends the shots of the model's accuracy run (same sampler, seed and order) at the configured distance until ``shots`` or the wall-clock budget is reached, with at most three shots in the block; ``+minutes=N`` on the command line replaces the budget. With ``weights`` (a list of WEIGHTS words, or ``derived``) it sends the shots of ``make accuracy-weights`` instead (``data_ppm``, ``meas_ppm``, ``block``, ``chunk``), each chunk once under each setting, and counts the model's failures per setting. With ``leak`` (a list of LEAK settings, 0 and 1) it sends the shots of ``make accuracy-leak`` (``p_ppm``, ``leak_ppm``, ``block``, ``chunk``), each chunk once under each setting on the same physical errors, the packets of LEAK 0 without flags"

Correlated decoding
-------------------

Correlated decoding (specification, section "Correlated decoding") is
checked at four levels: the model's own tests of the rule, the unit
testbenches of the register block, window manager and commit unit, the
bound checkers, and top-level cases that compare the block with the model
bit for bit. With CORR 0 the block must stay bit-exact and cycle-exact, so
every existing target must print the same cycle counts, latency lines and
WORST_CYC as on the RTL before the feature (commit 0dd32a3).

The four unit targets below pass on the correlated RTL (commits 9714d64 to
4ad1690), with every earlier check of each unit unchanged. With CORR 0 the
commit unit and the window manager were also run in lockstep against their
RTL before the feature, outside the tree, with no output differing over
about 450,000 cycles per seed (commit unit, seeds 1 to 12, zeroed and
random start state) and 4.5 to 6.9 million compares per build (window
manager, three builds). The distance-5 cases of ``make test-top-d5-dist``
and ``make test-top-d5-weights-mixed`` print the same cycle counts, latency
lines and WORST_CYC on commit 4531c5f as on commit 2fafef7, and every one of
the 92 earlier harness cases (37 at full size, 40 on the distance-5 build,
14 on the distance-3 build and the corner cases on the three-slice build)
gives the same log, cover counts included, on the correlated RTL and
harness as on commit 0dd32a3 with its harness.

.. csv-table::
   :header: Target, What the correlated cases check

   test-model, "the pairs widened on both sides at d = 3, 5, 9 and 17, the corner qubits left unpaired, marks taken from the commit layers only, the X decode unchanged by the field, marks ORed with the erasure flags, marks under unequal class weights, bit 22 of the CONFIG word and the refusal with a single basis, and the review cases: the example of the specification (a Y on (1, 0) at d = 3), a Y on each boundary qubit of each boundary vertex at d = 3 and 5 with no logical error, a buffer-region Y with and without an unrelated boundary cluster in the commit region (the same Z decode of its rounds), and Z on (0, 0) with X on (1, 0)"
   test-csr, "CORR accepted with BASIS 2 and refused with BAD_CONFIG with BASIS 0 or 1, read back in CONFIG and ACTIVE, a set that differs only in CORR opening a new epoch at the next packet, pending sets replaced and cancelled by CORR changes, and ``epoch_corr`` on the epoch table read port"
   test-wm, "The commit model raises ``marks_ready`` a random time after the X window's ``peel_done`` and answers mark reads. Every Z load beat's erasure image is compared with the rotated OR of the widened marks and the flags, worked out by the testbench itself, at distances 3, 5, 9 and 17 where the builds allow, with erasure on and off. No Z LOAD may start before ``marks_ready``, the mark reads come one per layer in order with ``mark_rd_last`` on the last, and the load rate stays at most 4 cycles per layer with erasure."
   test-commit, "A loader model reads marks every two cycles, and at random gaps of two or more, after ``marks_ready``. ``mark_rd_data`` is compared with the testbench's own record of folded edges (zero for unwritten rows and for rows at or above the commit layers) under random output backpressure with long holds. A withdrawn record must come back with the same fields, the next window must wait until after ``mark_rd_last``, and a reset of one cycle falls among the mark reads."

Every existing check of these four targets must still pass unchanged.

The bound checkers gain the following assertions. Each was seen firing on
a copy of the design or of its testbench kept outside the tree, with a
deliberate test bug aimed at it (eleven copies for the commit unit's rules
and eleven for the window manager's). The testbenches alone miss three of
the commit unit's bugs (a record withdrawn while a write-back waits, a
re-read held back until the marks are done, and an end beat that no longer
waits for the last fold write), which only the checker catches.

.. csv-table::
   :header: Checker, Assertion

   commit unit, "a record is withdrawn only in the cycle after a mark read, and comes back with the same fields"
   commit unit, "no write to a mask row of the X window between its end beat and ``mark_rd_last``"
   commit unit, "no mark read in a cycle with a fold read or write"
   commit unit, "``mark_rd_valid`` only while ``marks_ready`` is high"
   commit unit, "the next window never starts while ``marks_ready`` is high"
   window manager, "no LOAD of the Z basis of a correlated window while ``marks_ready`` is low"
   window manager, "mark reads only during the Z LOAD of a correlated window, one per layer in order, the last with ``mark_rd_last``"

Their cover properties must each be hit by ``make coverage``: a mark read in
a cycle in which a record read was due, a mark read while a record waits
with ``rec_ready`` low, the Z LOAD waiting for the fold report, a boundary
pair widened from a mark on one of its qubits only (once on the left side
and once on the right), and a mark on a qubit whose erasure flag is also
set.

The top-level cases run with CORR 1 and basis both unless the table says
otherwise, and compare every record, frame, observable and counter with the
model bit for bit. The review cases run in ``make test-top-d3-corr-review``
and ``make test-top-d5-corr-review``. The other cases are listed by what
they check, and their targets join ``TEST_TARGETS`` with their case files.

.. csv-table::
   :header: Case, Build, What it checks

   review cases, "d = 3 and d = 5", "a Y on each boundary qubit of each boundary vertex on both sides, alone in a commit layer, bit-exact and with no logical error in the frames and observables; a buffer-region Y beside an unrelated boundary cluster in the commit region and the same without it; Z on (0, 0) with X on (1, 0) and no Y at d = 3"
   placed Y errors, "d = 3 or 5", "a Y in a commit layer, in the buffer region, and on both sides of the commit line in rounds next to each other"
   marks and erasure, "d = 3 or 5", "marks with erasure on and off, a mark on a qubit that is already erased, and marks under unequal class weights"
   epoch rule, "d = 5, two streams", "CORR and BASIS changed in mid-run on one stream while another stream drains, and a set with CORR 1 and one basis refused with BAD_CONFIG, nothing changed"
   traffic, "full size; d = 5, two streams", "four streams at d = 9 with CORR 1 (full size); the output held until ingest overflows (d = 5)"
   reset, "d = 3 or 5", "a reset of one cycle while the Z LOAD reads marks, then new runs compared with a fresh model"
   generated, every distance, "Y errors with CORR 1 at every distance from 3 to 17, depolarizing and separate X, Y and Z rates, erasure on and off, random weights; a few fixed seeds in CI and a longer run outside it"

With ``no_logical=1`` on a run the harness also fails on any logical flip
of the corrected state. Every case above passes bit-exact on commit f80023c, in CI as
``make test-top-d3-corr``, ``make test-top-d3-corr-review``, ``make
test-top-d5-corr``, ``make test-top-d5-corr-review``, ``make
test-top-d9x4-corr``, ``make test-top-d5-corr-random`` and ``make
test-top-full-corr-random``. The harness also requires that the X records
of a correlated window pause for at most one cycle per layer while
``m_axis_tready`` is high, and that the records of every other window do
not pause at all.

The targets of the requirements are measured by dedicated runs outside CI,
like those of "Targets" below. Their figures are in the README.

.. csv-table::
   :header: Target, Run, Passes when

   accuracy-corr, "the model at d = 5 and 9 with shots built as in ``make accuracy``, W = 2d, basis both, data errors depolarizing at 1.5% (0.5% each of X, Y and Z), measurement errors 1%, enough shots for at least 100 failures without correlation at each distance, the same shots decoded with correlation on; beside it independent X and Z flips with 1.0% data flips seen by each basis", "with depolarizing noise the failure rate with correlation is below the rate without, and their Wilson 95% intervals do not overlap; the independent-flip run is reported whatever it shows"
   target-accuracy-corr-rtl-d5, "a subset of the depolarizing shots of accuracy-corr through the distance-5 build with CORR 1", "every record is bit-exact and the failure counts equal the model's on the same shots"
   target-latency-d17-corr, "one stream at d = 17 with the window and pacing of target-latency-d17, basis both, CORR 1, 2,000 rounds, data errors 0.1% split evenly into X, Y and Z, measurement errors 0.1%", "no round is dropped, every record is bit-exact and the 99th-percentile latency is below 2,000 cycles"
   target-latency-d9x4-corr, "four streams at d = 9 with the window, pacing and starts of target-latency-d9x4, basis both, CORR 1, 20,000 rounds per stream, the rates of target-latency-d17-corr", "the limits of target-latency-d9x4"

The Z LOAD of a correlated window also waits for the commit unit's fold
report, and each of its mark reads can hold back a record read of the X
window by up to two cycles. The two latency runs measure that cost against
the limits of the runs without correlation.

Leakage flags
-------------

Leakage flags (specification, section "Leakage flags") are checked by the
model's own tests, by the unit testbenches of ingest, the register block,
the window manager and the tile, and by top-level cases that compare the
block with the model bit for bit. With LEAK 0 nothing that the harness sends
or checks changes. The harness reads LEAK_ROUNDS only in cases that turn
LEAK on, so every earlier case gives the same log, cover counts and cycle
counts included, with the LEAK harness as with the harness before it. This
was checked on the distance-3 build for dist_03.txt, corr_d3_regions.txt,
corr_d3_reset.txt, review_tile_erasure.txt, review_tile_reset_link.txt and
weights_d3_03.txt on the RTL of release 1.2
(byte-identical logs). The generated correlated cases are also written
byte-identical by their generator after it was shared with the leakage one.

The harness keeps its own reading of the stream rule and checks the model's
window images against it, so a case fails on the model as well as on the
block. For every accepted round it forms the stored flags (the round's
erasure flags, its data-qubit flags and the held flags of the stream's last
accepted round) and holds the round's data-qubit flags for the next one. The
held flags are cleared by a final round, by a dropped packet with the final
mark and by reset, and a dropped round leaves them as they were. Every
window's erasure image must equal the stored flags (with the widened marks
of a correlated Z window on top), and its time erasures must equal the
measure-qubit flags of its basis at the tile of each stabilizer, none on the
newest layer of a final window or in code-capacity mode. LEAK_ROUNDS is
compared with the harness's count of accepted rounds that carry a flag
inside the code, and that count with the model's.

Data-qubit flags are placed with ``leak data=Q``, measure-qubit flags with
``leak x=K`` and ``z=K`` (packet order), and ``flip=1`` gives the flagged
stabilizer a wrong outcome in the same round. A directed run places its
flags and data errors by hand with every other error off, so the erased
edges are the only reason it decodes right, and it ends with
``no_logical=1``. As an example, at d = 3 and W = 6 a Z on qubit (1, 2) in
round 2 only is flagged in round 2. The flag erases (1, 2) in layer 2, the
last commit layer, and the held flag erases it in layer 3, so the pair of Z
errors closes across the commit line with no growth step.

.. csv-table::
   :header: Case, Build, What it checks

   leak_d3_regions, d = 3, "a data-qubit flag with a Y in a commit layer, with an X in the buffer region, on the last commit layer (held into the first buffer layer and into the first layer of the next window) and on the newest layer of the first window (held into the round after it); measure-qubit flags with wrong outcomes on the first layer, the last commit layer, the buffer region and the newest layer of a non-final window; flags on every measure qubit of the final round, whose frame equals that of the same run without them; LEAK on and erasure off throughout"
   leak_d3_modes, d = 3, "LEAK with erasure on, in code-capacity mode (measure-qubit flags ignored), with CORR 1, under every weight 1 and every weight 7 with wrong outcomes, a flagged final round followed by a new run (no held flags carried), and one-cycle resets between a flagged round and the next, during a Z LOAD and between rounds"
   leak_drops, "d = 3 and d = 5", "a packet dropped for framing between two flagged rounds, a flagged packet with the final mark dropped for framing, and a flagged round with a Y on its flagged qubit dropped for overflow between accepted flagged rounds (the stored flags of the next round hold only the round before the drop)"
   leak_d5_regions, d = 5, "the placements of leak_d3_regions at W = 10, flags on stabilizers off the array diagonal"
   leak_d5_epoch, "d = 5, two streams", "LEAK switched off and on again between runs of stream 0 while stream 1 drains its LEAK windows, with erasure off and on, and CLR_COUNTERS between runs"
   leak_d5_review, d = 5, "review cases 33 and 34: basis Z alone with one Z measure-qubit flag off the diagonal, and X bit 4 flagged in the final round with no effect on the frame"
   leak_review_large, "full size", "review cases 29, 30 and 33 at d = 9 and 17: LEAK on and erasure off with random flags, every measure qubit flagged in the last commit layer with wrong outcomes at both ends of the packet order, erasure and leakage flags past position 255 and write-backs across the commit line in the same round, and basis Z alone with one Z flag off the diagonal"
   leak_d9x4, "full size", "four streams at d = 9, LEAK on and erasure off, random flags, backpressure and input gaps"
   leak_random_DD, "d = 3 and 5 on the distance-5 build (one and two streams), d = 3 on the distance-3 build, d = 7 to 17 full size", "generated by ``dv/tests/gen_leak_random.py``: LEAK on at every distance, code capacity and phenomenological, erasure on and off (every distance has a run with erasure off), random weights, CORR 1 in some runs, random leakage at p_L from 0.5% to 4%; the residual check runs on every run, whose final round draws no measure-qubit leakage"

The first form of leak_drops.txt sent its last run as soon as the held
output was released. On the distance-3 build its first round arrived while
all 16 round slots were still full, 7 cycles before the first record of the
oldest window left, so the block dropped it for overflow as specified, and
the harness, which does not model overflow timing, expected its records. A
copy of the case that cleared OVERFLOW after the release read it set again,
and the failure was the same with LEAK off. The case now waits for every
record after the release, as epoch_drop_overflow.txt does.

The CI targets are ``make test-top-d3-leak``, ``make test-top-d5-leak``,
``make test-top-d5-leak-review``, ``make test-top-full-leak-review``, ``make
test-top-d9x4-leak``, ``make test-top-d5-leak-random``, ``make
test-top-d3-leak-random`` and ``make test-top-full-leak-random``. The load
rate at d = 9 with LEAK on is a unit test of the window manager (``make
test-wm``).

Every case of the eight CI targets passed bit-exact on the leakage RTL of
commit 12db837 with the harness of commit e35cc20,
each target run through make with the CI builds: the distance-3 build in
0 to 3 seconds a case, the distance-5 build in 1 to 8, and the full-size
build in 11 to 52 (leak_d9x4.txt took 52 seconds on the shared machine, near
the one-minute limit). Every cover point above that these cases name was
hit. ``make coverage`` in the CI run of commit 3a2b37f, with these runs
merged, gives 100% of lines and branches and hits every cover point of this
plan. All 119 run logs of the earlier top-level CI cases are the same on
commit 3371ab3 as on commit 1455b7e, the RTL and harness just before
leakage flags.

.. csv-table::
   :header: Target, What the leakage checks of the unit testbenches cover

   test-csr, "LEAK read back in CONFIG at once and in ACTIVE only after the format switch, a set pending whole with its LEAK change, LEAK with every field combination the refusal rules allow, ``epoch_leak`` on each entry, LEAK_ROUNDS counting, a clear against a pulse in the same cycle, reset and wrap"
   test-ingest, "LEAK packets at every distance with erasure on and off, lengths right, short and long, held flags over accepted rounds, over a round dropped for framing and one dropped for overflow, cleared by a final round, a dropped final packet and a one-cycle reset, each term of the stored flags on its own, every measure qubit flagged at d = 9 and 17 with erasure flags past position 255 and write-backs, ``leak_round`` pulses"
   test-wm, "LEAK windows at distances 3 to 17 in both bases with erasure on and off, code capacity and final windows (time erasure zero), non-final windows (the open boundary kept), correlation with LEAK and erasure off, every measure qubit flagged at d = 17, the rows read per layer and the load rate with LEAK (2 cycles a layer for small codes, 6 in the steady state at d = 11 and above)"
   test-tile, "a time erasure at LOAD (up bit and busy) across a time edge at every time weight 1 to 7, on the open time boundary, on a vertex without an up port, and random ones on half the seeds with the old runs repeated without them"
   test-array, "random time erasures from the measure-qubit rule on half the phenomenological windows, compared with the model's window decode, and directed cases across an erased time edge and on the open boundary"

A copy of the harness that left the Z measure-qubit flags out of every
packet, while its model still took them, failed leak_d5_review.txt at its
first ``check`` (GROW_STEPS 2, expected 0). The records of that case matched
all the same, so a missing time erasure there shows only in the counters.
A copy that left out the data-qubit flags failed leak_d3_regions.txt at its
first ``check`` in the same way. Both copies were built outside the tree.

The targets of the requirements are measured by dedicated runs outside CI.
Their figures go into the README with the commits they ran on.

.. csv-table::
   :header: Target, Run, Passes when

   target-latency-d17-leak, "one stream at d = 17, W = 34, basis both, LEAK on, erasure off, 2,000 rounds paced one per 575 cycles, X and Z data errors and measurement errors of 0.1%, p_L = 0.1%", "no round is dropped, every record is bit-exact and the 99th-percentile latency is below 2,000 cycles"
   target-latency-d17-leak-corr, "the same with CORR 1 and data errors of 0.1% split evenly into X, Y and Z", the limits of target-latency-d17-leak
   target-latency-d9x4-leak, "four streams at d = 9 with the window, pacing and starts of target-latency-d9x4, LEAK on, erasure off, 20,000 rounds per stream, the rates of target-latency-d17-leak", the limits of target-latency-d9x4
   target-accuracy-leak-rtl-d5, "the first 2,000 shots of ``make accuracy-leak`` at d = 5 (p = 0.5%, p_L = 0.5%, seed 1, blocks of 500) through the distance-5 build, each chunk of 20 with LEAK 0 and again with LEAK 1 on the same physical errors, then ``kuf_model_run leak`` on the same shots with its export", "every record is bit-exact, every shot ran under both settings with its residual checks, and the failure counts (X, Z and either, per setting, and the shots failing under both) equal the sums over the export's shots"

``make target-accuracy-leak-rtl-d5`` passed on the RTL of commit 12db837
with the harness of commit e35cc20: all 2,000
shots ran under LEAK 0 and LEAK 1 (48,000 records and 8,000 residual checks,
every one bit-exact), and the failures were X 7, Z 9 and either 16 with LEAK
0, and X 2, Z 3 and either 5 with LEAK 1, with 5 shots failing under both,
the same counts as the sums over the model's export of those shots. Only the
counts were compared with the export, not its rounds.

The latency targets have not been measured to the end. Their optimised
build was not ready in time, so target_d17_leak.txt and
target_d17_leak_corr.txt were started on the CI build of the full-size
harness (the same RTL and cycle counts, about 400 cycles a second on the
shared machine) and read at their progress lines. After 400 of their 2,000
rounds, over the first 22 windows, the run with CORR 0 gave p50 1,939 and
p99 2,472 cycles and the run with CORR 1 p50 1,945 and p99 2,572, with no
drop and every record bit-exact so far. Both runs were stopped after round
1,100 (63 windows), when the run with CORR 0 read p50 1,952 and p99 2,474
(largest 2,502) and the run with CORR 1 p50 1,892 and p99 2,572 (largest
2,639). Two copies of
target_d17_leak.txt, read the same way, show where the time goes. With
LEAK off the first 10 windows gave p50 1,194 and p99 1,527, and with LEAK on
and p_L = 0 (no flag in any packet) the first 22 gave p50 1,401 and p99
1,758. The packets of the three runs differ in length, so their error draws
differ too. The flag rows cost about the 272 cycles a window of the budget,
and the flags themselves add about 500 more at p50, which the budget does
not count. These partial figures are above the 2,000-cycle limit, so the
targets are likely to be missed. target-latency-d9x4-leak was not started.

Formal proofs
-------------

``make formal`` proves the tile-link handshake, root monotonicity and
bounded completion on the 3 x 3 x 4 array with SymbiYosys
(``formal/kuf_array.sby``, ``formal/kuf_tile.sby`` and
``formal/kuf_completion.sby``). The harnesses (``rtl/formal/``) leave every
input free within the rules the window manager keeps: one legal
configuration held from reset, LOAD first with every layer in order, only
LOAD, MERGE, GROW and PEEL as commands, PEEL between a decode and the next
LOAD, commands only after the completion rule has seen the array quiet, load
beats of any loaded layer after PEEL (contact jobs), READ and READ_MARK only
after PEEL, and never a load and an access in one cycle. The phase order
within a decode is left free, so the proofs also cover orders the window
manager never issues, such as GROW straight after LOAD. The
tile harness drives one tile at a free position of the array, held from
reset. Its role, select and ID pins carry what the array's row and column
decode (``kuf_tile_decode``) gives that position at the configured distance,
so the tile proofs cover every position of the 3 x 3 array and every legal
distance at once. A copy of the harness pinned to the corner tiles (row 0,
slot 0 and row 2, slot 2) reached the stall witness as well. The neighbours
may do anything the four-phase order allows, as long as they acknowledge
within 8 cycles while the inputs rest, which ``tile_ack`` proves of every
tile as a receiver. The prover takes one immediate assertion per property.
The layer stores are clock gated, so the tasks of ``kuf_array.sby`` and
``kuf_tile.sby`` run with multiple clocks at two solver steps per cycle. The
completion tasks read a model in which ``formal/ungate.tcl`` has turned every
clock gate into an enable of the flip-flops it clocks, and take one step per
cycle.

.. csv-table::
   :header: Target, Property, Engine, Depth, Wall time, Result

   formal-handshake, "four-phase order and stable data at every tile port, both directions, boundary cells included (completion lemmas assumed)", smtbmc yices (k-induction), 8 steps (4 cycles), 26 s, proved
   formal-root, "no layer's root rises between loads (read from the tile's layer store)", smtbmc yices (k-induction), 6 steps (3 cycles), 15 s, proved
   formal-completion_tree, "CPL_DEPTH quiet cycles of every tile and token-tree node give a quiet root, and an active tile reaches the root after CPL_DEPTH cycles", smtbmc yices (k-induction), 12 steps (6 cycles), 17 s, proved
   formal-tile_ack, "a tile at any position acknowledges every request within 8 cycles while the inputs rest", abc pdr, unbounded, 11 s, proved
   formal-tile_progress, "an active tile at any position with nothing arriving takes its next scan within 14 cycles", abc pdr, unbounded, 11 s, proved
   formal-cpl_lemmas, "the completion lemmas in every reachable state, and the root low from cycle 7 of rest after LOAD and PEEL, contact beats counted as inputs", smtbmc yices (k-induction), 12 steps (12 cycles), 28 s, proved
   formal-cpl_grow, "at rest in GROW no tile measure rises or exceeds 118, some tile measure falls at least every second cycle until the array is still, a still array stays still and the root falls 5 cycles later (lemmas assumed)", smtbmc yices (k-induction), 6 steps (6 cycles), 29 s, proved
   formal-cpl_lemmas_s1, "as cpl_lemmas, one retiming slice per link", smtbmc yices (k-induction), 12 steps (12 cycles), 27 s, proved
   formal-cpl_grow_s1, "as cpl_grow, one slice per link, tile maximum 318", smtbmc yices (k-induction), 8 steps (8 cycles), 31 s, proved
   formal-reach_message, "a message is acknowledged (must fail)", abc bmc3, "60 steps, reached at step 19", 25 s, reached
   formal-reach_root, "a root falls (must fail)", abc bmc3, "60 steps, reached at step 17", 23 s, reached
   formal-reach_completion, "the array is still active 8 cycles after the last input (must fail)", abc bmc3, "80 steps, reached at step 25", 24 s, reached
   formal-reach_stall, "a tile waits 8 cycles for its next scan (must fail)", smtbmc yices, "60 steps, reached at step 27", 4 s, reached
   formal-reach_full, "in MERGE a message makes an edge of weight 3 or more newly full (must fail)", smtbmc yices, "60 steps, reached at step 9", 2 s, reached
   formal-reach_cpl_idle, "the root still active in cycle 6 of rest after LOAD or PEEL (must fail)", "abc bmc3 and smtbmc yices", "24 steps, reached at step 10", 27 s, reached
   formal-reach_cpl_grow, "the array not yet still in cycle 8 of rest in GROW (must fail)", "abc bmc3 and smtbmc yices", "30 steps, reached at step 16", 89 s, reached
   formal-reach_cpl_step, "a GROW cycle from cycle 6 of rest on in which no tile measure falls, on one layer without time edges or accesses (must fail)", "abc bmc3 and smtbmc yices", "40 steps, reached at step 25", 155 s, reached

The completion tasks read the whole array with its command, completion and
token trees and its links, at any legal distance and depth. ``cpl_lemmas``
proves the lemmas that every state reached under the rules keeps, and the
GROW tasks assume them, so make runs ``cpl_grow`` after ``cpl_lemmas`` (and
``cpl_grow_s1`` after ``cpl_lemmas_s1``). In the idle phase a scan job in
stage 1 is now a contact job whose load beat arrived the cycle before, and
the idle lemma allows it. The completion reach tasks start from reset with
no lemma assumed and run two engines, abc bmc3 and smtbmc yices. Their
witnesses show that the LOAD and PEEL bound cannot be one cycle shorter,
that GROW can still hold work in cycle 8 of rest, and that a step of two
cycles is needed. A stall cycle in GROW needs edges that a MERGE has filled,
and ``reach_cpl_step`` did not reach one within the 600 s limit on the full
input space (abc bmc3 had cleared at least 18 of the 30 steps). It now runs
on one layer, without time edges or accesses and with every token taken at
once, which still gives a legal trace.

The specification (Completion bound) gives the figures that follow from
these tasks on the 3 x 3 x 4 array, with and without one slice per link. The
bound after LOAD and PEEL is proved outright, with contact beats counted as
inputs. For GROW the tile measures are proved, and the last step, a sum over
the nine tile measures, was done by hand, because the solvers did not get
through additions over the tiles. GROW now floods the odd flag as it grows,
so its tiles no longer finish on their own and the sum that the ODD phase
needed before is needed here. A vertex with neither parity nor busy weighs
twice the vertex weight (12, or 32 with one slice) and an odd vertex not yet
busy or scanned weighs it once. To that come the tile's messages in flight,
its pushes and its scan, as before. The tile maximum is 118, or 318 with one
slice, so the bound is ``4 + 2 (9 M + 2) + 5``, which gives 2,137 cycles of
rest, or 5,737 with one slice. The new measure closed on the first attempt
in both forms. The bound after MERGE is argued, not proved. We tried
measures of the same kind for MERGE, but a vertex that receives a larger
root over a fully grown edge turns busy to answer it while no root falls, so
the answer has to be charged to a later root decrease, and every such
measure we found gave a bound no tighter than the argued one. Before the
measures, a global bounded-response task on the array (BMC to 150 steps) did
not decide within 30 minutes, and a per-tile bound on the quiet time (96
cycles) was still undecided after 7 minutes of abc pdr. The MERGE bound
therefore rests on the hop and scan counts of the specification, which are
argued, and on ``tile_ack`` and ``tile_progress``, which are proved at s =
0. No completion proof covers links with more than one slice or another
array size.

``make -k formal`` ran the 17 tasks one after another on the redesigned tile
(LOAD, MERGE, GROW and PEEL, with contact jobs, the working tree of commit
c546cb0 before it was committed) in 9 minutes 18 seconds, with the class weights and basis free formal
inputs (1 to 7, changed only in the cycle of a LOAD command), and every task
gave its expected result. The wall times of the table come from that run.
Each task uses at most two solver processes. The task list before the
redesign had 19 tasks, which took 16 minutes 14 seconds on the weighted RTL
of commit 7ec7db8. The ODD tasks (``cpl_odd``, ``cpl_odd_s1`` and
``reach_cpl_odd``) are gone, ``cpl_grow`` and ``cpl_grow_s1`` now carry the
merged GROW measure, and ``reach_cpl_step`` replaces ``reach_cpl_odd``. An
array-wide witness of a heavy edge (bmc to depth 72) was too slow and is not
in the target.

Every task fails on a timeout (600 s) or an unknown result. Two checks of
the redesign did not close at first. ``handshake`` failed its induction
step, because a read or a contact job now loads the message register and
the induction could start in a state where one meets a pending message. It
now assumes the completion lemmas, which exclude that state, and make runs
it after ``cpl_lemmas``. ``cpl_lemmas`` itself needed three new lemmas: the
rules' PEEL flag follows the last command, the tile's contact flag follows
the last LOAD or PEEL, and a load beat or read reaches a tile only in the
idle phase.

Each proved property also stands as a concurrent assertion in the bound
checkers: the handshake in the link checker and the array checker, root
monotonicity in the tile checker and, through the access bus, in the array
checker, the completion tree and the acknowledge and scan bounds in the
array checker, and the completion lemmas, tile measures and phase bounds in
the completion checker (``rtl/formal/kuf_completion_checker.sv``), which
also asserts the GROW bound that the sum gives. The array checker
asserts the general completion bound of the specification after every
phase. It also asserts that after LOAD or PEEL the root is low from cycle
``LEVELS + 2 + 1 + CPL_DEPTH`` of rest (the command tree, the two-stage tile
pipeline with its write-back cycle, and the completion tree), for every
array size. After LOAD and PEEL no tile scans, sends or holds a token, so
only the tree depths change with the size. That gives 7 cycles on the
3 x 3 x 4 array, where it is proved, and on the 6 x 2 array of distance 5,
5 on the 4 x 1 array of distance 3, 9 on the 10 x 4 array of ``test-array``
and 11 at full size. The other sizes rest on this argument and on
simulation. ``test-array``, ``test-array-slices3``, ``test-array-d3`` and
``test-array-d5`` passed with the assertion in place, and the top-level
tests at full size were not rerun.

``make formal-sim`` runs these assertions in the simulator on the same array
under random stimulus: random decodes with random configurations, dense and
sparse erasures, held tokens, reads mixed into every phase, rests of up to
the whole completion bound, and a random initial layer store, over three
seeds with link slices 0, 1 and 3. It fails on any failed assertion or a
phase watchdog. The last run passed all nine in 90 seconds, and the longest
activity after the last input was 73 cycles without slices, 67 with one and
100 with three. On the redesigned tile an earlier form of the testbench and the tile
checker failed each of the nine runs 9 to 16 times on the tile checker's
read rule (``a_read_outputs_free``), which then also refused a read right
behind a contact job, although a contact job sends nothing. The rule now
refuses only a growth scan in stage 1, and the testbench waits out the
peeling engine's settling time after a contact pass, as the engine does.
On commit 69cc5ad all nine runs passed in 95 seconds (about 30 contact
passes each), with the longest activity after the last input 71 cycles
without slices, 128 with one and 183 with three. A copy of the completion checker with
the GROW tile maximum set to 30 and without the contact job in the idle
rule, a deliberate test bug, fired both assertions (slices 0, seed 1, 20
windows). The concurrent twin of the read rule accepts a read on a tile
with nothing pending in any phase, because the testbench also reads after
a quiet MERGE. The rules' own PEEL flag has no twin, since the simulation
has no rules model. The scan, acknowledge, read-root and completion-bound
assertions were each seen to fire on a copy of the checker with the bound
tightened or the comparison reversed, and the PEEL rule on a copy of the
testbench that skips every second PEEL. On the current tile the scan and
acknowledge assertions fired again on such copies (bounds of 5 and 2
cycles, seed 1), and ``tile_ack`` failed at step 9 on a copy of the tile
harness that asserts a bound of 2 cycles. The LOAD and PEEL assertion fired
on a copy of the array checker whose bound is one cycle shorter, a
deliberate test bug. In the simulator on the 3 x 3 x 4 array (slices 0,
seed 1) the copy failed 112 times, first at simulation time 205. In the
``test-array`` build (10 x 4 x 12, seed 1) it stopped the run on its first
case at simulation time 45, with the root still active in cycle 8 of rest.

Corner cases of the requirements
--------------------------------

.. csv-table::
   :header: Corner case, Tests

   a cluster that touches both boundaries, "test-top-corners, test-top-weights-boundary, test-peel"
   a cluster that straddles the commit line, "test-top-corners, test-top-weights-boundary, test-peel"
   a round in which every stabilizer fires, "test-top-corners, test-array"
   a mode change while another stream drains, "test-top-epoch-drain, test-top-review-config, test-csr"
   output backpressure held until ingest overflows, "test-top-overflow"

Second review cases
-------------------

.. csv-table::
   :header: Case, Rule in the specification, Test

   "12, LOAD before the previous write-back", "Windows, Service", "test-top-review-writeback: d = 3, W = 6, basis X, one stream, output held while 48 rounds with measurement errors (p = 0.06) arrive, then released; records, frames and counters bit-exact, write-back cover point required"
   "13, split configuration change", "Configuration", "test-top-review-config: a d = 5 run in progress, a set with distance 3, W = 2 and code-capacity written in mid-run; STATUS.PENDING checked, the rest of the run decoded under its old epoch and the next run under the new one, bit-exact"
   "14, stagger against a shared round count", "Windows, Stagger", "test-top-review-stagger: four streams at d = 9, W = 18 started 0, 1, 5 and 6 rounds of 575 cycles apart; every STAGGER value checked against the rule and the shared round count, every record bit-exact"
   "15, frame at the start of a run", "Commit", "test-top-review-frames: a run with a Z and an X error on qubit (0, 0) leaves both observables at 1; they stay 1 while the next run has no commit and read 0 after its first commit, with frames compared to the model at each point"

Cover points
------------

The harness counts these events from the model's windows and from the ports,
prints the counts at the end of a test, and a test fails when a cover point
named in its case file was not hit. ``make coverage`` sums the counts over
every case and fails unless each point below was hit at least once.

The same target merges the simulator's line and branch coverage of the
shipped RTL (checkers and formal wrappers excluded) from the unit, array and
top-level runs, together with the cover properties of the bound checkers. It
fails below 90% of lines or of branches, or when a cover property was never
hit. The top-level and array builds of ``make test`` carry the coverage
points, so ``make coverage`` merges the runs that ``make test`` left and
repeats only those that are missing or older than their binaries. Lines that
no legal stimulus can reach are listed in ``dv/coverage/exclusions.tsv``, each
with its reason and its source text, so the list fails as soon as the RTL
moves.

.. csv-table::
   :header: Cover point, Meaning

   dist_N, a window decoded at distance N (every odd N from 3 to 17)
   basis_x / basis_z, a window decoded in that basis
   codecap, a window decoded in code-capacity mode
   erasure_edge, a window with an erased edge
   final_window, a final (closed) window
   staggered_first, a first window shortened by k > 0
   writeback, a window that toggles an event of its first buffer layer
   boundary_cluster, a peeled cluster rooted at the boundary
   multi_step, a window needing more than one growth step
   drop_overflow, a round dropped for overflow
   drop_framing, a packet dropped for framing
   dropped_final, a dropped packet with the final mark
   format_switch, a set with a format change opened at ingest
   layout_switch_owed, "a format switch between d = 9 or below and d = 11 or above whose first beat was offered while records of earlier rounds were still owed"
   backpressure, an output beat held by ``m_axis_tready``
   input_gap, an input beat with ``s_axis_tvalid`` low inside a packet
   reset_traffic, a reset while traffic is in flight
   both_boundaries, a boundary cluster with boundary edges on both sides of the code
   straddle, a cluster with vertices on both sides of the commit line
   all_fire, a layer in which every stabilizer of the code has an event
   bad_config / irq, a refused configuration and the interrupt sequence
   epoch_open, an in-place set opened by a first beat
   epoch_full, a CONFIG write refused with EPOCH_FULL
   write_at_first_beat, a CONFIG write taking effect in the cycle a first beat is accepted
   write_inside_packet, a CONFIG write taking effect between a first beat and its TLAST
   residual, a run whose accumulated masks were checked against its true error
   weighted, a window decoded with weights other than every weight 2
   unequal_diagonals, a window whose two diagonal weights differ
   nwse_w1 / nwse_w7, an NWSE edge made full by growth in a window whose NWSE weight is 1 or 7
   nesw_w1 / nesw_w7, the same for NESW
   time_w1 / time_w7, "the same for TIME, the open time boundary included"
   boundary_w1 / boundary_w7, the same for BOUNDARY
   growth_saturated, "a vertex odd in a GROW phase with ``g`` already 7, so that ``g`` saturates"
   erasure_weighted, an erased edge in a window whose weight for its class is not 2
   settings_checked, a window whose ``cfg_basis`` and ``cfg_weights`` were checked against the model
   weights_at_first_beat, a WEIGHTS write taking effect in the cycle a first beat is accepted
   weights_inside_packet, a WEIGHTS write taking effect between a first beat and its TLAST
   leak_window / leak_codecap, a window of a LEAK epoch decoded in the phenomenological or the code-capacity model
   leak_round / leak_final_round, "an accepted round with a leakage flag inside the code, and such a round marked final"
   leak_rounds_checked, LEAK_ROUNDS read non-zero and equal to the count of flagged accepted rounds
   leak_data_directed / leak_meas_directed, a data-qubit or measure-qubit flag placed by a ``leak`` step
   leak_data_commit / leak_data_buffer, a data-qubit flag in a commit layer below the last one or in the buffer region (or a final window)
   leak_data_last_commit, a data-qubit flag on the last commit layer of a non-final window
   leak_data_newest, a data-qubit flag on the newest layer of a non-final window
   leak_held_into_buffer, held flags of the last commit layer erasing the first buffer layer
   leak_held_first_layer, held flags of the round before a window erasing its first layer
   leak_held_over_drop, a round dropped for framing or overflow while the stream holds a flag
   leak_meas_first_layer / leak_meas_last_commit / leak_meas_layer, "a measure-qubit flag of the window's basis on its first layer, its last commit layer or another layer below the newest"
   leak_meas_open_boundary, a measure-qubit flag on the newest layer of a non-final window (its open time boundary erased)
   leak_meas_final_ignored, a measure-qubit flag on the newest layer of a final window (ignored)
   leak_meas_codecap, a measure-qubit flag in a code-capacity window (ignored)
   leak_meas_off_diagonal, a measure-qubit flag on a stabilizer whose tile is off the array diagonal
   leak_meas_every, a layer with a flag on every measure qubit of the window's basis
   leak_time_edge, a window loaded with an erased time edge
   leak_padding, a packet with every bit past the code set in its three flag sections
   flip_directed, an outcome flipped by a ``leak`` or ``flip`` step

The edge rule in MERGE has cover properties of its own in the array and
tile checkers, which ``make coverage`` merges with the others and reports by
file, line and name. A spatial edge is found first by the receiver that sets
its full bit on a ROOT message while the far end's bit in the same layer is
still clear. Every port direction must see this, so both ends of both
diagonals are seen finding a new edge first. Two tiles that grew together can
also set both ends in the same cycle, and such a tie counts for both ports. A
time edge keeps its one bit in the lower layer. The upper layer finds it
newly full on the lower layer's push while that bit is clear, and the lower
layer finds it on the upper layer's push, which sets the bit. The second
case counts only when the upper layer had not found the edge before in the
same window, so the bit is set on the upper layer's initiative.

.. csv-table::
   :header: Cover property, Checker, Meaning

   c_new_edge_nw, array, "a receiver sets its NW full bit on a ROOT message while the far end's SE bit is clear"
   c_new_edge_ne, array, the same for NE against the far end's SW bit
   c_new_edge_sw, array, the same for SW against the far end's NE bit
   c_new_edge_se, array, the same for SE against the far end's NW bit
   c_new_time_edge_upper, tile, "the upper layer, on a ROOT push from below, finds the time edge's sum reaching the TIME weight while the lower layer's up bit is clear"
   c_new_time_edge_lower, tile, "the lower layer sets its up bit on a ROOT push from above, and the upper layer had not found the edge since the lower layer's LOAD"

Targets
-------

The requirements' targets are measured by dedicated runs, never by CI tests,
and every figure quoted in the documents names the make target that measured
it. Target 3 (tile area) is measured on a synthesized tile and target 4
(logical error rate at distance 9 below distance 5 at p = 0.5%) by the
model's accuracy run (``make accuracy``). Targets 1 and 2 (no overflow, and
a 99th-percentile window latency under 2,000 cycles) are run on the RTL in
the top-level harness, built a second time for speed at ``-O2`` with two
Verilator threads and the bound checkers on (``make harness-fast``). On the
weighted array the checkers cut its speed several times over, so
``HARNESS_FAST_CHECKERS=0`` builds it without them in a folder of its own
and ``HARNESS_FAST_THREADS`` sets the threads. The README says which build
each figure came from. These
runs take far longer than a CI test and stay outside CI.

.. csv-table::
   :header: Target, Case file, Run

   target-latency-d17, target_d17.txt, "d = 17, W = 34, basis both, phenomenological noise with p = 0.1% for data (X and Z drawn apart) and measurement errors, one stream, 2,000 rounds paced one per 575 cycles"
   target-latency-d9x4, target_d9x4.txt, "four streams at d = 9, W = 18, the same noise, basis both, 20,000 rounds per stream paced one per 575 cycles, starts offset by 0, 613, 1,789 and 2,511 cycles, STAGGER checked against the rule"
   target-latency-d17-w4, target_d17_w4.txt, "the run of target-latency-d17 (d = 17, 2,000 rounds, p = 0.1%, both bases, one stream) with every weight 4"
   target-latency-d17-w7, target_d17_w7.txt, "the same with every weight 7"
   target-accuracy-rtl, accuracy_rtl.txt, "the shots of ``make accuracy`` (p = 0.5%, seed 1) at d = 9 and then d = 5 through the block, as many as ``ACCURACY_MINUTES`` (30 by default) allow per distance"
   target-accuracy-weights-rtl, accuracy_weights_rtl.txt, "the shots of ``make accuracy-weights`` (data errors 0.2%, measurement errors 2%, seed 1, blocks of 500) at d = 9 and then d = 5, each chunk of 10 shots sent with every weight 2 and again with the derived weights 0x74777477, as many as ``ACCURACY_WEIGHTS_MINUTES`` (40 by default) allow per distance; the model's failures are counted for each setting"
   target-accuracy-weights-rtl-d5, accuracy_weights_rtl_d5.txt, "the first 4,000 shots of ``make accuracy-weights`` at d = 5 (data errors 0.2%, measurement errors 2%, seed 1, blocks of 500) through the distance-5 build with its checkers, each chunk of 10 shots under every weight 2 and again under 0x74777477, every shot run whatever the time; the model run then decodes the same shots, and the target fails on a record mismatch, a shot not run, a run basis without its residual check, or a failure count unlike the model run's"

The requirements state targets 1 and 2 for equal weights. The two weighted
runs are measured and reported against the same limits, no round dropped
and a 99th percentile below 2,000 cycles. A pair of defects one edge apart
needs ``ceil(w / 2)`` growth steps, four at weight 7 against one at weight
2, so these runs take more growth steps per window than target-latency-d17.

Every record of these runs is compared with the model bit for bit, and the
check step compares frames, observables and every counter, so a dropped
round fails the run. The latency of a window runs from the cycle its last
round is accepted (last input beat) to the last beat of its committed
records in both bases, and a window of basis "both" counts once. The latency
step fails when any window has no sample or the 99th percentile is not below
the limit of the case, and then prints where the cycles go, split at the
port events of each window: last round to the end of the first X record, the
X records, the end of the X records to the end of the first Z record, and
the Z records.

The accuracy rates always come from the model over the whole set of 50,000
shots per distance. The RTL run only shows that the shots it reached decode
bit for bit as in the model, and it leaves the true error of every shot
without residual syndrome.

Results
~~~~~~~

The weighted RTL was measured again, because its phases differ from release
1.0 (GROW sends no message and MERGE sends on every neighbour port) even
where its records are the same. These runs used the optimised build, with
the checkers on and two threads for the distance-17 runs and without them
and with six threads for the four-stream run.

.. csv-table::
   :header: Target, Windows, Latency p50 / p99 / max (cycles), DROP_OVF, Records, State

   target-latency-d17, "117 (234 per basis)", "1,169 / 1,605 / 1,668", 0, "4,000, bit-exact", "passed, every weight 2, 1,152,632 cycles, design RTL of commit 25fa971, WORST_CYC 949 equal to the harness's longest decode"
   target-latency-d17-w4, "117 (234 per basis)", "1,401 / 1,803 / 1,805", 0, "4,000, bit-exact", "passed, every weight 4, design RTL of commit 25fa971"
   target-latency-d17-w7, "117 (234 per basis)", "1,792 / 2,215 / 2,234", 0, "4,000, bit-exact", "latency limit missed, every weight 7, design RTL of commit 25fa971"
   target-latency-d9x4, "8,890 (17,780 per basis)", "478 / 784 / 1,109", 0, "160,000, bit-exact", "passed, every weight 2, 80,000 rounds, 11,504,351 cycles in 91 minutes, RTL of commit acb8247, WORST_CYC 774 (window 15,847) equal to the harness's longest decode"

``make target-accuracy-weights-rtl-d5`` (design RTL and harness of commit
7696ca7) sent 4,000 shots under each setting in 15 minutes: 96,000 records
and 16,000 windows bit-exact, every residual clean, and 1, 2 and 3 failures
(X, Z, either) under every weight 2 against 0, 1 and 1 under the derived
weights, one shot failing under both, equal to the model run on the same
shots. The harness counts the failures of its own model, which equal the
block's because every record matched. The case sets a time budget far
beyond the run so that every shot runs.

The four-stream run first reached 400 cycles a second while other jobs
shared the machine and 1,100 to 2,900 once it had six cores to itself,
because its six threads meet at every cycle and wait for the slowest.

The runs below were made on the RTL of release 1.0.

The optimised build runs at 800 to 970 cycles a second on the four-stream
run, with its two threads given priority over other jobs, and at 140 to 400
cycles a second on a machine crowded with builds. Its generated model was compiled partly at
``-O1`` (the harness objects at ``-O2``) to finish the build in time, and the
checkers were on throughout.

.. csv-table::
   :header: Target, Windows, Latency p50 / p99 / max (cycles), DROP_OVF, Records, State

   target-latency-d17, "117 (234 per basis)", "1,145 / 1,518 / 1,553", 0, "4,000, bit-exact", "passed, 2,000 rounds, 1,152,366 cycles, at commit 2618eb6, WORST_CYC equal to the harness's longest decode"
   target-latency-d9x4, "8,890 (17,780 per basis)", "478 / 778 / 1,122", 0, "160,000, bit-exact", "passed, 80,000 rounds, 11,504,330 cycles, at commit 16e7ae1, WORST_CYC 771 (window 15,847) inside the port bracket"
   target-accuracy-rtl, "3,642 (7,284 per basis)", none, 0, "51,808, bit-exact", "passed within 30 minutes per distance (``ACCURACY_MINUTES=30``) at commit 2618eb6: 1,013 shots at d = 9 and 2,629 at d = 5 of 50,000 each, every residual clean"

Both latency runs stayed below the 2,000-cycle target with no round
dropped. The four-stream run used the RTL of commit 16e7ae1, before the
decoder reset, the completion rule for one-level trees and the decode probe,
so it checked WORST_CYC against the port bracket only. The later RTL changes
leave the full-size logic equal apart from the reset of the decoders. The accuracy rates (1.4e-3 at d = 5
and 8.0e-5 at d = 9) come from the model over all 50,000 shots per distance.
At distance 17 the latency splits as follows (p50 / p99 in cycles): 554 /
753 from the last round to the end of the first X record, 96 / 96 for the X
records, 418 / 646 until the end of the first Z record, and 96 / 96 for the
Z records.
WORST_CYC read 776 (window 107, an X window with two growth steps), equal
to the longest decode that the harness measured, and inside the port bracket
of that window.

Decode length
~~~~~~~~~~~~~

The two events that bound a decode are wires inside ``kuf_top``, so we bind
a small testbench probe (``dv/harness/kuf_tb_probe.sv``) to it in every
Verilator build of the harness. At each rising clock edge the probe passes
four values from before the edge to the harness through a DPI-C call:
``rst_n``, a LOAD and a PEEL on the array command bus (``cmd_valid`` with
``cmd_code``), and the peeling engine's ``peel_done``. With each LOAD it also
passes ``cfg_basis`` and ``cfg_weights`` from the nets between the window
manager and the array. Decodes end in service order, so the harness pairs the
n-th ended decode with the n-th window whose first record leaves and fails
when its basis or class weights differ from those the model decoded it with.

The harness applies the decode length rule of the register table in the
interface document by itself. A LOAD opens a decode and records its cycle,
and a later LOAD before the end opens it again. PEEL marks the open decode as
peeling, and ``peel_done`` in that state ends it. The length saturates at
1,048,575 cycles, and the ends are numbered from reset or the last counter
clear to give the window. A ``peel_done`` outside a decode's peel phase is
counted as a fault. Reset clears the figures when the probe sees ``rst_n``
low. A counter clear is placed in the cycle before its write response rises,
and a decode that ended in that same cycle stays counted, because its window
pulse comes one cycle later and so after the clear. No case writes
CLR_COUNTERS outside reset, so this clear rule is not exercised by the
current cases.

Every latency step prints WORST_CYC and WORST_WIN next to the harness's own
longest decode and its window, and it fails unless both pairs are equal,
WINDOWS equals the number of ended decodes and no stray ``peel_done`` was
seen. A harness built without the probe fails the step with a message that
says so. The netlist build has no such wires and runs no latency step.

The harness also keeps a bracket from the port times as a further check. A
decode cannot start before the window's last round is accepted, and it must
end before the last beat of the window's first record, because that record
needs the whole correction. From below, every MERGE and GROW phase lasts
at least ``KUF_CMD_DEPTH + KUF_TILE_PIPE_DEPTH + KUF_CPL_DEPTH +
max(KUF_CPL_DEPTH, 2)`` cycles under the completion rule. Windows are numbered in the order their first
records leave, which is the service order. WORST_CYC must be at least the
longest lower bound over all windows and lie within the bracket of the
window that WORST_WIN names. The bracket of the second basis of a window
also holds the first basis's decode.

The probe lies outside ``rtl/``, and its coverage is switched off, so the
coverage figures still count only shipped RTL.

