Design review
=============

The plan was reviewed before design work by readers who had only the
requirements and the plan, and who worked concrete cases through it. Every
fault below was shown with such a case and fixed in the plan, and the
specification now carries the fix. A second reading of the plan later added
cases 12 to 15, the review of the configuration epochs and integer edge
weights cases 16 to 20, and the review of the tile redesign (GROW spreading
the odd flag as it grows, busy as a bit of the layer word, the contact pass
and the response held in the message register) cases 21 to 24. That review
worked 23 cases through the new rules and found no wrong result, only the
two wording faults and two unstated rules below. The review of correlated
X/Z decoding numbered its three faults 17 to 19, and they are cases 25 to
27 here. The review of leakage flags numbered its seven faults 20 to 26, and
they are cases 28 to 34.

The last column names the top-level test or run that covers the fault and
its result on the design as of this revision. "Planned" means the test is
described in the test plan but does not run yet. Unit tests named here are
kept by their units, and their results are not recorded in this table.
The results of cases 1 to 20 were obtained on the design of release 1.0,
before integer edge weights, and have not been repeated on the weighted
design. Cases 21 to 24 name runs on the redesigned tile. Cases 25 to 27 name runs
on the correlated RTL (commit 4ad1690). Cases 28 to 34 name runs on
the leakage RTL of commit 12db837 with the harness of commit e35cc20.

.. csv-table::
   :header: No., Failing case, Severity, Fix, Covered by
   :widths: 4, 34, 10, 26, 26

   1, "A phase ends on stale quiet: the completion root still shows the previous phase's quiet tail, or a parity toggle or a token in a tree node is not yet visible, so ODD ends before any tile saw it. Three odd clusters with roots 5, 30 and 50 that merge in one growth step leave root 5 with parity 0, and PEEL runs on an odd cluster.", wrong result, "The quiet count starts broadcast + pipeline + completion depth cycles after each command, and token-tree nodes and every issued toggle count as active until they have passed the target tile.", "test-top-corners (every stabilizer fires, passes); test-top-slices3-corners in CI (three retiming slices per link, the corner cases on the same seed) and test-top-slices3 outside CI (the eight distance cases on the same seeds). test-array and test-array-slices3 (the chain merge 5-30-50 and every stabilizer firing on a 10 x 4 x 12 array, same seeds, pass). The window manager's checker is on in test-wm and at the top level."
   2, "The peeling engine enqueues a vertex twice when several reads are in flight. In the 4-cycle 17-10-18-26 both reads of 10 and 26 return 18 as unvisited, and the reverse pass emits edges with syndrome {9, 17} instead of {17, 18}.", wrong result, "Each candidate is checked against the IDs enqueued since its read was issued, and the min tree is sampled only after every outstanding mark has landed.", "test-top-dist-small, test-top-dist-large and test-top-traffic, bit-exact against the model (pass). The directed 4-cycle and ladder clusters and the no-revisit assertion are in the peeling engine's unit test, not run for this table."
   3, "The stagger is lost after the first window: first windows of 18, 16, 14 and 12 layers each commit 9, so all four streams fall due together from the second window on and the last stream misses the latency target.", target missed, "The first window keeps a full buffer region: it is W - k layers and commits W/2 - k.", "test-top-traffic and test-top-review-stagger (four streams, STAGGER read back and followed by the model, pass). make target-latency-d9x4 (four streams at distance 9, starts offset by different amounts) ran 11,200 of its 80,000 rounds before it was stopped: no drop, p99 797 cycles, bit-exact. The full run has not been made."
   4, "The end of run is not stored with the rounds. A final round dropped on overflow, or a final packet one word short, leaves the next run's first round XORed with the old run, and a window spans two runs.", "wrong result, lost data", "Every buffered round carries an end-of-run bit and windows are cut there. A dropped final packet clears the reference and marks the newest buffered round of the stream as end of run.", "test-top-overflow (finals inside the dropped rounds) and test-top-config (a short final packet), both pass."
   5, "A format change has no cut point: a distance change applied while a final window decodes frames the next run at one distance and decodes it at another, and back-to-back runs never leave the block idle.", "wrong result, change never applied", "Format fields switch at ingest at the first packet after every stream's last round was final. Every buffered round carries its epoch, and every window is decoded with the epoch of its first round. STATUS.PENDING shows a waiting change.", "test-top-review-config (a format change in mid-run, and one while another stream drains, pass)."
   6, "Parallel boundary edges have no tie-break: a vertex at a corner of the code has two boundary edges, and the RTL and the model may emit different data qubits.", model mismatch, "Edges are examined in increasing neighbour ID and then increasing port index.", "test-top-corners (lone errors at the four corners and on every boundary of a distance-7 code, Z errors for the X graph and X errors for the Z graph, pass)."
   7, "The tile area target was eased by excluding the read multiplexer and write decode, over 1,000 cells together.", target at risk, "Only the storage elements are excluded. One pipeline read port, parallel column reads and a clock gate per layer.", "make tile-area in CI: one tile netlist for every array position, its position and role pins free, 1,491 cells besides the store flops, under 1,500, for the tile of release 1.0. The weighted tile has not been measured."
   8, "W = 0 or W = 1 is accepted and the commit pointer never moves.", hang, "W must be even and 2 to 34, and other sets are refused with BAD_CONFIG.", "test-top-config (every refused configuration, passes)."
   9, "Reset keeps the previous-round reference and the frames, so after a reset in mid-traffic the first events and frames come from before it.", wrong result, "Per-stream valid bits, cleared by reset, make them read as zero until written.", "test-top-reset (reset in mid-decode and mid-packet, an AXI4-Lite read and a packet in the first cycle after reset, new runs compared with a fresh model, pass)."
   10, "The buffer schedule has no slot for the commit write-back, so a row write or the write-back is lost when a load takes every loader slot.", lost data, "The write-back owns one cycle in four of the buffer's fixed schedule, which ingest uses while no write-back waits, so it is done within 9 cycles of its request and before the next load of that stream and basis.", "test-top-writeback-full-rate (back-to-back input on four streams at distance 9 with erasure while windows load and commit, then distance 11 without erasure, the 9-cycle bound asserted by the buffer checker), test-top-corners and test-top-overflow (measurement errors across the commit line, write-back cover point hit), test-top-traffic (four streams with erasure), all pass."
   11, "Layers at or above the window length are never loaded, and a scan that sees their power-up bits sends a token to a real root.", wrong result, "Column scans are masked to the loaded layers.", "Every top-level test starts from a random initial state of all registers and memories without reset (passes). test-array starts the layer store of a 12-layer array from random values and loads windows shorter than the store (passes)."
   12, "A queued window loads before the previous window of its stream and basis has written back its first buffer layer. With d = 3, W = 6 and the output held, window n commits a time edge from round 2 to round 3, and window n+1, already ready, reads round 3 before the toggle lands.", wrong result, "LOAD of a stream and basis waits until the previous window of that stream and basis has written back, whatever the time between them.", "test-top-review-writeback (backlog behind a held output with measurement errors on the commit line, bit-exact, passes)."
   13, "A configuration change is split: distance waits for the end of the run, while window size and noise model apply at once, so the rest of a d = 17 run is decoded with two-layer windows and no time edges.", wrong result, "A set that changes a format field waits whole for the format switch, and every window is decoded under the epoch of its first round, which holds the whole set.", "test-top-review-config (a new set written in mid-run, the old run finishes under its old settings, bit-exact, passes)."
   14, "A fixed stagger makes streams that start at different times collide. At d = 9 and W = 18 streams started 2, 4 and 6 rounds after stream 0 all fall due at round 18 and then every 9 rounds.", target missed, "k is chosen at run start from a round count shared by all streams and shown in the STAGGER register.", "test-top-review-stagger (starts 0, 1, 5 and 6 rounds apart, every STAGGER value checked against the shared round count, passes). The partial make target-latency-d9x4 run above covers unequal starts (0, 613, 1,789 and 2,511 cycles) with STAGGER checked."
   15, "Frame and observable are undefined at the start of a new run: the observable keeps the previous run's value, so a run without errors reports flip 0 and running value 1.", wrong result, "Both frames and both observables of a stream restart from zero at the first commit of each run, and keep the previous values until then.", "test-top-review-frames (observables and frames before and after the second run's first commit, passes)."
   16, "The epoch table fills and hangs ingest. Four in-place changes one packet apart fill the four entries at d = 17, W = 34, and a packet that waits for entry 0 to free up holds ``s_axis_tready`` low, while entry 0 frees only when the window of rounds 0 to 33 commits, which needs rounds that can no longer arrive.", hang, "Ingest never waits for an epoch in the middle of a run. A set without a format change that needs an entry while all four are in use is refused with EPOCH_FULL and changes nothing, and a set equal to the newest epoch opens nothing.", "test-top-epoch-full (a new W after each of the first four packets, the fourth write refused, no input stall, CONFIG, ACTIVE and PENDING unchanged, records bit-exact before and after, passes); test-csr and test-ingest for the entry choice."
   17, "Two rules for the first window of a change: one applied a change from the next window after the write, the other from the first window whose first round came after it, and in a running stream they disagree. A round's epoch was taken at framing in one place and at acceptance in another.", model mismatch, "One rule: a round carries the epoch current when its first beat is accepted, a write that takes effect in that same cycle applies from the next packet, and every window is decoded under the epoch of its first round.", "test-top-epoch-timing (a write taking effect in the cycle of a first beat, and writes between a first beat and its TLAST, W = 2 so every window shows its epoch, passes). test-top-soak-inplace and test-top-streams-modes-short pass. test-top-epoch-drain (the interface's example, a basis change and a W change on one stream while the other drains) passes, and test-top-d5-epoch-random runs twelve generated cases of in-place writes, replaced sets and EPOCH_FULL bursts."
   18, "The write-back meets the next load. With the output held, a queued window of the same stream and basis can load right after a commit, before the toggled events of the first buffer layer are written back, and shrinking W in the middle of a run reaches the same state.", wrong result, "Already held off: LOAD of a stream and basis waits until the previous window of that stream and basis has written back (case 12), whatever W the windows have.", "test-top-epoch-held (output held while 24 rounds of W = 10 and 20 of W = 2 arrive, measurement errors on the commit line, write-back and residual cover points required, passes)."
   19, "Diagonal classes swap under the Z rotation. The rotation ``(i, j) -> (d - j, i)`` turns one diagonal into the other, so with Z weights 1 and 5 on the two diagonals, weights assigned by the array's orientation join two defects through the boundary instead of through their edge.", "wrong result, model mismatch", "Classes are physical orientations, the same in both bases. For a Z window the array hands the tiles the two diagonal weights swapped.", "test-top-weights-diagonal (unequal diagonal weights in each basis, bit-exact against the model, which assigns classes by physical orientation). Planned."
   20, "A set applied in halves. If a WEIGHTS write took effect on its own, software that writes CONFIG and then WEIGHTS would have a packet between the two open an epoch with the new basis and the old weights, which no write ever gave as a set, and a later packet open a second epoch.", wrong result, "WEIGHTS only stages. The next CONFIG write takes the staged weights into its set, which applies whole, and a set with a format change waits whole.", "test-top-weights-staging (CONFIG and WEIGHTS writes with packets between them, every window's basis and weights checked against the model at its LOAD). Planned."
   21, "The tile section said parity is clear in every loaded layer from the quiet MERGE on. A window with one lone defect ends its first MERGE quiet with that vertex its own root and parity 1, which is why the odd flag is high and GROW follows, so a checker written from the sentence fires on every decode that grows.", documentation, "The rule names the last MERGE, the one the window manager follows with PEEL.", "No test: a wording fault. The tile checker's and the array testbench's list checks use the corrected rule (``make test-tile``, ``make test-array``)."
   22, "The peeling engine section said the contact pass starts in the cycle after the root's response, but a boundary root is never read: the only response is the sampled vertex's, which shows root 0. The checker of the pass's first beat needs that exact cycle.", documentation, "The pass starts in the cycle after the response of the sampled vertex whose root is 0.", "The peel checker asserts the first beat, the order of the beats and the settling after them (``a_contact_first``, ``a_contact_no_gap``, ``a_boundary_settled``), ``make test-peel``."
   23, "A parity toggle that lands on a vertex that has meanwhile adopted a smaller root and finished its MERGE scan: if it only flipped parity, the vertex would hold parity 1 with busy clear, no token would be reported, the odd flag and the GROW list (both parity with busy clear, no root check) would see it, and GROW would grow a cluster that is not odd.", "wrong result if the rule were missing", "The rule was in the tile but not stated: a toggle on a vertex that is no longer its own root also sets busy, so its next MERGE scan reports the token. The tile section now states it.", "The stray toggle case of ``make test-tile`` (a toggle on ID 5 whose root is 3 turns into a token for root 3, at both cycle parities), and the tile checker's word checks."
   24, "The gather of a two-layer non-final window whose only boundary contact is the up edge of its top layer needs the up entry of the response's boundary roles to find the parent port, and the documents said the roles come from the spatial role pins.", documentation, "The tile forms the time entries of the response roles, the open time boundary included, from the target's layer and the window's configuration as the read passes stage 1. The tile section now says so.", "``make test-top-d3-review-tile`` (two-layer windows whose newest layer meets the open time boundary under unequal weights, bit-exact) and the contact cases of ``make test-tile`` on the open time boundary."
   25, "A mark on the wrong boundary qubit. At d = 3 a lone Y on (1, 0) fires only the X stabilizer (1, 1), whose boundary edges (0, 0) and (1, 0) fill together, and the peeling engine takes the lower port, so the X decode emits (0, 0). A mark on (0, 0) alone joins the Z stabilizer (1, 0) to the boundary and leaves the Z stabilizer (2, 1) to grow to the bottom row, and the Z decode flips qubits (0, 0) and (2, 1), which with the error on (1, 0) make a logical X.", wrong result, "A mark on either boundary qubit of a boundary X vertex marks both (the boundary pairs of the specification). The Z decode then starts with (0, 0) and (1, 0) erased and corrects (1, 0) without a growth step.", "``make test-top-d3-corr-review`` and ``make test-top-d5-corr-review`` (a Y on each boundary qubit of each boundary vertex, both sides, at d = 3 and 5, bit-exact against the model and with no logical error), and the same cases in ``make test-model``. All pass."
   26, "Marks from the buffer region would depend on an unrelated cluster. Every boundary cluster shares root 0, so when a boundary cluster of the commit region is peeled, the engine walks the boundary clusters of the buffer region with it and emits their edges before the commit rule discards them. A Y beside the boundary in the buffer region would be marked only when some unrelated boundary cluster sits in the commit region.", inconsistent result, "Marks are the committed X corrections only, the mask rows of the commit layers. A buffer-region round is marked when a later window commits it.", "``make test-top-d3-corr-review`` (a buffer-region Y beside an unrelated boundary cluster in the commit region, and the same Y without that cluster, each bit-exact against the model). ``make test-model`` requires the same Z decode of the Y's rounds in both. Both pass."
   27, "Weight 0 assumes that Y errors are about as likely as Z errors. Under independent X and Z flips a qubit that the X decode corrected carries an X flip only as often as any other qubit. At d = 3 with Z on (0, 0) and X on (1, 0) and no Y, the X decode flips (0, 0), and the mark on (0, 0) erases a Z-graph edge that no X error backs. Here the widened mark on (1, 0) happens to cover the X error and the decode is right, but with Z on (0, 0) and X on (2, 0) the same two erased edges join the Z stabilizer (2, 1) to the top boundary and leave a logical X, which the decode without correlation avoids.", accuracy loss, "The specification says that correlation suits depolarizing-like noise and stays off otherwise, and the interface says when software sets CORR.", "``make accuracy-corr`` runs independent X and Z flips beside the depolarizing runs, correlation on against off on the same shots, and reports what it shows. The case of Z on (0, 0) and X on (1, 0) runs in ``make test-model`` and, bit-exact, in ``make test-top-d3-corr-review``. At d = 5 correlation lowers the shot failure rate under depolarizing noise (9.15e-3 against 1.13e-2) and raises it under independent flips (1.48e-2 against 1.16e-2), intervals apart in both."
   28, "Load cost against the wrong baseline. At d = 17 with LEAK on and erasure off (the conditions of the latency targets) the loader reads the flag row and the fourth row besides the basis row, 6 cycles a layer instead of 2, so a window grows by 272 cycles, not 140, and the p99 estimate of 1,760 becomes about 1,890 (about 1,900 with correlation).", budget, "The cost is given as four more cycles a layer against erasure off, the estimate and the budget table follow, and the loader may use slots that ingest leaves idle.", "``make target-latency-d17-leak`` and ``make target-latency-d17-leak-corr`` (d = 17, p = 0.1%, p_L = 0.1%, LEAK on, erasure off, 2,000 rounds, CORR 0 and 1): p99 under 2,000 cycles and no overflow. Not run to the end. Partial runs on the CI build, stopped after 1,100 rounds (63 windows), gave p99 2,474 (CORR 0) and 2,572 (CORR 1), against 1,619 with LEAK off over its first 10 windows (test plan, section "Leakage flags")."
   29, "Stored flags not loaded. With LEAK on and erasure off, buffer-row rules that store, spill and load the erasure flags only with erasure on make a loader drop every leakage erasure that the model applies.", model mismatch, "Every rule that stores, spills or loads erasure flags applies with erasure or LEAK on.", "``make test-top-d3-leak`` (leak_d3_regions.txt, d = 3) and ``make test-top-full-leak-review`` (leak_review_large.txt, d = 9 and 17), LEAK on and erasure off, bit-exact, the harness checking every window's erasure image and time erasures against its own reading of the rule; the generated cases of every distance hold a run with erasure off. All pass."
   30, "Measure-qubit flags do not fit at d = 17: 288 flags against the 256 bits of the fourth row, and the free bits of the event rows start at 177, above the erasure spill, so a careless placement needs a fourth read or overwrites spill flags.", budget or wrong result, "X flags in row 3 [0 +: 144], Z flags in row 3 [144 +: 112] and the Z event row [177 +: 32].", "``make test-top-full-leak-review`` (leak_review_large.txt): at d = 17 every measure qubit of both bases flagged in the last commit layer, the last 32 Z stabilizers among the wrong outcomes, erasure flags on qubits 256, 271 and 288 and a leakage flag and a Y on qubit 260 in the same round, the corrections written back across the commit line, bit-exact. Passes."
   31, "Small-code load rate unstated. At d = 9 the budget table gave 4 cycles a layer with erasure, which would cost four streams about 72 cycles a pair of decodes with LEAK on.", budget, "A small code reads its one row per layer in 2 cycles whatever the flags.", "The load rate at d = 9 with LEAK on in ``make test-wm`` (kept by the window manager), ``make test-top-d9x4-leak`` (four streams at d = 9, LEAK on, bit-exact, passes) and ``make target-latency-d9x4-leak`` (20,000 rounds a stream, not run yet)."
   32, "A round dropped for overflow loses its data-qubit flags, so the next accepted round, which carries the random errors of the dropped one through the XOR reference, is not erased at that qubit. Model and RTL agree.", accuracy under overflow, "No change. The dropped round's events are lost as well, and taking its flags into the held flags at judgement would race an earlier round still waiting for hand-over. The specification states it.", "``make test-top-d3-leak`` and ``make test-top-d5-leak`` (leak_drops.txt): a flagged round with a Y on its flagged qubit dropped for overflow between accepted flagged rounds, and a flagged round before a packet dropped for framing, bit-exact, the harness requiring that the stored flags of the next accepted round hold only the flags of the round before the drop. Both pass."
   33, "Measure-qubit flags rotated twice. Ingest stores the Z events in tile order, while the erasure flags are stored in physical order and rotated by the loader, so a loader that rotates the Z measure-qubit flags as well puts each on the wrong tile and erases the wrong time edges.", wrong result, "Ingest maps the measure-qubit flags to tile order exactly as it maps the events, and the loader takes them as they are.", "``make test-top-d5-leak-review`` (leak_d5_review.txt, d = 5) and ``make test-top-full-leak-review`` (leak_review_large.txt, d = 17): basis Z alone with one Z measure-qubit flag and a wrong outcome on a stabilizer off the array diagonal, bit-exact. Both pass."
   34, "A measure-qubit flag in the perfect last round. At d = 5 and W = 10 the X(2,2) measure qubit leaks in the final round and its outcome flips. The flag is ignored on the newest layer of a final window, the lone event grows to the nearest boundary, and a chain that no error backs is committed. Model and RTL agree, but the residual check fails and the accuracy figures carry the chain.", wrong residual in tests and figures, "The sampler draws no measure-qubit leakage in a run's last round, as it draws no measurement error there, and the specification gives this as the reason the flag is ignored.", "The generated cases at every distance (``make test-top-d5-leak-random``, ``make test-top-d3-leak-random`` and ``make test-top-full-leak-random``) with the residual check on every clean run, and leak_d5_review.txt in ``make test-top-d5-leak-review``: X bit 4 flagged in the final round with its outcome right gives the frame of the same run without the flag. All pass."
