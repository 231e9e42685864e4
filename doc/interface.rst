Keelung-UF interface
====================

The block ``kuf_top`` has one clock, one synchronous reset and four bus
ports: syndrome rounds come in on an AXI4-Stream slave, corrections leave on
an AXI4-Stream master, and configuration, counters and frames sit behind an
AXI4-Lite slave. This page gives everything seen at those ports. The decode
rules behind them are in the specification, and the shared names (``KUF_*``)
are in ``rtl/include/kuf_defs.vh``.

Ports
-----

.. csv-table::
   :header: Port, Dir, Width, Meaning

   clk, in, 1, "the only clock, 575 MHz"
   rst_n, in, 1, "synchronous reset, active low"
   scan_en, in, 1, "test enable of every clock gate in the tile array, held low in functional operation"
   s_axis_tdata, in, 64, round packet data
   s_axis_tvalid, in, 1, beat valid
   s_axis_tready, out, 1, beat accepted
   s_axis_tlast, in, 1, last beat of a round
   s_axis_tid, in, 2, stream
   s_axis_tuser, in, 1, "bit 0 on the TLAST beat: final round of a run"
   m_axis_tdata, out, 64, record data
   m_axis_tvalid, out, 1, beat valid
   m_axis_tready, in, 1, beat accepted
   m_axis_tlast, out, 1, last beat of a record
   m_axis_tid, out, 2, stream
   m_axis_tuser, out, 2, "bit 0 basis (0 X, 1 Z), bit 1 record kind (0 mask, 1 logical)"
   s_axil_awaddr, in, 12, write address
   s_axil_awvalid, in, 1,
   s_axil_awready, out, 1,
   s_axil_wdata, in, 32, write data
   s_axil_wstrb, in, 4, "byte strobes, a write changes only its strobed bytes"
   s_axil_wvalid, in, 1,
   s_axil_wready, out, 1,
   s_axil_bresp, out, 2, always OKAY
   s_axil_bvalid, out, 1,
   s_axil_bready, in, 1,
   s_axil_araddr, in, 12, read address
   s_axil_arvalid, in, 1,
   s_axil_arready, out, 1,
   s_axil_rdata, out, 32, read data
   s_axil_rresp, out, 2, always OKAY
   s_axil_rvalid, out, 1,
   s_axil_rready, in, 1,
   irq, out, 1, "high while a sticky STATUS flag and its IRQ_MASK bit are both set"

The top level has three parameters. ``MAX_DISTANCE`` (17) and
``MAX_WINDOW`` (34) set the largest distance and window of the build (see
CONFIG and ACTIVE below), and ``LINK_SLICES`` (default 0) is the number of
retiming slices in every tile link, which changes latency only, never a
result.

``scan_en`` is the test enable of the clock gates in front of the layer
stores and the message registers of every tile. When it is high every gate
passes the clock, as scan shifting needs, and the stores no longer hold their
contents, so it must be low whenever the block decodes.

Every transfer follows the AXI rules: a valid stays high with its payload
stable until the matching ready is seen. While ``rst_n`` is low every ready
and valid output and ``irq`` are low. A transfer offered in the first cycle
after reset ends is handled like any other.

Round packets
-------------

Each round of a stream is one packet on ``s_axis``. ``TID`` of the first beat
names the stream, ``TLAST`` closes the round, and ``TUSER[0]`` of the
``TLAST`` beat marks the final round of a run. Packets of different streams
must not interleave, and TID should stay constant within a packet.

A packet holds up to six sections, each starting on a fresh 64-bit word.
Bit ``k`` of a section is beat ``k / 64``, bit ``k % 64`` of that section.
Bits past the end of a section are ignored.

.. csv-table::
   :header: Section, Bits, Index of a bit

   X stabilizers, "(d*d - 1)/2", "``r * (d-1)/2 + m`` for array row ``r = 0..d`` and slot ``m = 0..(d-3)/2``, raw measurement of the X stabilizer in tile (``r``, ``m``)"
   Z stabilizers, "(d*d - 1)/2", "same index on the rotated array, the Z stabilizer that the rotation places in tile (``r``, ``m``)"
   erasure flags, "d*d, only with erasure on", "physical order ``r * d + c``"
   data-qubit leakage flags, "d*d, only with LEAK on", "physical order ``r * d + c``"
   X measure-qubit leakage flags, "(d*d - 1)/2, only with LEAK on", "as the X stabilizers"
   Z measure-qubit leakage flags, "(d*d - 1)/2, only with LEAK on", "as the Z stabilizers"

The rotation and the plaquette of every tile are in the specification,
section "Geometry". At distance 3, X bits 0 to 3 are the X stabilizers at
plaquettes (0, 2), (1, 1), (2, 2) and (3, 1), and Z bits 0 to 3 the Z
stabilizers at (2, 3), (1, 2), (2, 1) and (1, 0).

The sections come in the order of the table, so with LEAK on and erasure
off the data-qubit leakage flags follow the Z stabilizers directly. The
packet length in beats is fixed by the distance, the erasure mode and the
LEAK mode:

.. csv-table::
   :header: Distance, Stabilizer bits per basis, Neither, Erasure, LEAK, Erasure and LEAK

   3, 4, 2, 3, 5, 6
   5, 12, 2, 3, 5, 6
   7, 24, 2, 3, 5, 6
   9, 40, 2, 4, 6, 8
   11, 60, 2, 4, 6, 8
   13, 84, 4, 7, 11, 14
   15, 112, 4, 8, 12, 16
   17, 144, 6, 11, 17, 22

A packet with any other length, or with a stream that is not below the
configured stream count, is dropped whole for framing. A round with no free
slot in its stream is dropped whole for overflow. ``s_axis_tready`` can be
low in any cycle, and rounds are dropped rather than held when the buffer is
full. The only long hold is the format switch, when the packet that would
open the epoch of a new format waits until an epoch is free and, if DIST
moves between 9 or below and 11 or above, until no earlier round is still
buffered (see "Configuration epochs" below).

Output records
--------------

The decoder sends one record per committed round and basis. ``TID`` is the
stream, ``TUSER[0]`` the basis and ``TUSER[1]`` the record kind, the same on
every beat of a record, and ``TLAST`` is set on its last beat. Unused bits
are zero.

.. csv-table::
   :header: Kind, Beat, Bits, Content

   full mask, header, "31:0", sequence number of the round
   full mask, header, "36:32", distance of the window
   full mask, "mask beat ``n``, ``n = 0..ceil(d*d/64) - 1``", "63:0", "correction mask bits ``64n`` to ``64n + 63``, physical order ``r * d + c``"
   logical, only, "31:0", sequence number of the round
   logical, only, 32, flip (parity of the mask over the observable's support)
   logical, only, 33, running observable after this round

A full-mask record is 2 beats long up to distance 7, 3 at 9 and 11, 4 at 13,
5 at 15 and 6 at 17. The X-basis record of a round carries Z corrections
(from the X graph), and the Z-basis record carries X corrections.

Records of one stream and basis leave in round order. With basis "both" the
X records of a window's committed rounds come before its Z records. The order
between streams follows the order in which their windows were served. A
held ``m_axis_tready`` stops decoding and never drops a record. Once the
buffer is full, further rounds are dropped for overflow.

Registers
---------

Registers are 32 bits wide at word addresses. Reads of unmapped addresses
return 0, writes to them and to read-only registers are ignored, and every
response is OKAY.

Every writable register honours the byte strobes. A write changes only the
strobed bytes and keeps the others at their read value, so a byte write of
``0xab`` with ``s_axil_wstrb = 4'b0010`` to a ROUND_PERIOD of ``0x1234``
leaves ``0xab34``. A write-one-to-clear bit is cleared only when its byte is
strobed, and CTRL.CLR_COUNTERS acts only when byte 0 is strobed. A CONFIG
write is checked and accepted as the merged word, that is CONFIG with the
strobed bytes replaced.

.. csv-table::
   :header: Address, Name, Access, Reset, Content

   0x000, ID, RO, 0x4B554631, block identifier
   0x004, VERSION, RO, 0x00010003, "version 1.3 (major in bits 31:16, minor in bits 15:0)"
   0x008, CTRL, W, 0, "bit 0 CLR_COUNTERS clears every counter, reads as 0"
   0x00C, STATUS, "RW1C, RO", 0, sticky flags and state (below)
   0x010, IRQ_MASK, RW, 0, "bits 3:0, one per sticky STATUS flag"
   0x014, CONFIG, RW, 0x00022211, "the last accepted set (below)"
   0x018, ACTIVE, RO, 0x00022211, "the newest epoch, in the CONFIG layout"
   0x01C, ROUND_PERIOD, RW, 575, "bits 15:0, cycles per round of the stagger's round timer"
   0x020, WINDOWS, RO, 0, decoded windows (each basis counts once)
   0x024, CLUSTERS, RO, 0, peeled clusters
   0x028, GROW_STEPS, RO, 0, GROW phases
   0x02C, DROP_OVF, RO, 0, rounds dropped for overflow
   0x030, DROP_FRAME, RO, 0, packets dropped for framing
   0x034, WORST_CYC, RO, 0, longest decode of one window in cycles
   0x038, WORST_WIN, RO, 0, the WINDOWS count of that window
   0x03C, OBSERVABLES, RO, 0, "bit ``2s`` X-basis and bit ``2s + 1`` Z-basis observable of stream ``s``"
   0x040, STAGGER, RO, 0, "bits ``6s + 5 : 6s`` stagger ``k`` of stream ``s``'s current run, updated 6 to 11 cycles after the TLAST beat of the run's first round at distance 9 and below, 12 to 35 cycles after it above"
   0x044, FRAME_SEL, RW, 0, frame read selection (below)
   0x048, FRAME_DATA, RO, 0, 32 bits of the selected frame
   0x04C, WEIGHTS, RW, 0x22222222, "edge weights staged for the next CONFIG write (below)"
   0x050, LEAK_ROUNDS, RO, 0, "accepted rounds that carry at least one leakage flag"

Counters are 32 bits and wrap. ``ROUND_PERIOD`` 0 behaves as 1.

A decode of one basis starts in the cycle the window manager issues LOAD to
the array and ends in the cycle the peeling engine reports the window done,
which is the cycle after the commit unit takes the engine's end mark. That is
at least two cycles after the window's last correction, and a window without
corrections ends the same way. A LOAD that comes before that end starts the
decode again. The decode length is the end cycle minus the start cycle, and
it stops at 1,048,575 (20 bits) rather than wrapping. A LOAD in cycle 100
and the done report in cycle 876 thus give 776. Every end counts as one
window, so the n-th end after reset or a counter clear is WINDOWS count n. A
decode longer than ``WORST_CYC`` replaces it and stores its WINDOWS count in
``WORST_WIN``, and a tie keeps the older window. Reset and CLR_COUNTERS set
both registers to 0.

STATUS
~~~~~~

.. csv-table::
   :header: Bit, Name, Access, Meaning

   0, OVERFLOW, RW1C, a round was dropped for overflow
   1, FRAMING, RW1C, a packet was dropped for framing
   2, BAD_CONFIG, RW1C, "a CONFIG write was refused as an invalid set, its own fields or the staged weights"
   3, EPOCH_FULL, RW1C, a CONFIG write was refused because every epoch entry was in use
   8, PENDING, RO, "an accepted set waits for its epoch to open (at the next packet, or at the format switch)"
   9, BUSY, RO, "a packet is in progress, a round is buffered, or a window is being decoded, committed or sent"

A packet is in progress from the cycle after its first beat is accepted up
to and including the cycle of its TLAST beat, also when it is later dropped.
A read whose address is accepted in the cycle after the TLAST of a dropped
packet sees BUSY low again, unless a round is buffered or a window is under
way. A dropped packet of one beat therefore never shows in BUSY.

CONFIG and ACTIVE
~~~~~~~~~~~~~~~~~

.. csv-table::
   :header: Bits, Field, Reset, Values, Applies

   "4:0", DIST, 17, "odd, 3 to 17", format switch
   "13:8", WIN, 34, "even, 2 to 34", next packet
   "17:16", BASIS, 2, "0 X, 1 Z, 2 both (3 is refused)", next packet
   20, CODECAP, 0, "0 phenomenological, 1 code-capacity", next packet
   21, ERASURE, 0, "0 off, 1 erasure flags in every packet", format switch
   22, CORR, 0, "0 off, 1 correlated X/Z decoding (needs BASIS 2)", next packet
   23, LEAK, 0, "0 off, 1 leakage flags in every packet", format switch
   "25:24", STREAMS, 0, "stream count minus one", format switch
   28, LOGICAL, 0, "0 full-mask records, 1 logical records", next packet

Other bits are ignored on write and read as 0. A write is refused with
BAD_CONFIG when DIST is even or outside 3..17, WIN is odd or outside 2..34,
BASIS is 3, CORR is 1 with BASIS 0 or 1, or STREAMS is above 0 with DIST
above 9. A refused write changes nothing.

CORR turns on correlated decoding (specification, section "Correlated
decoding"). The Z decode of each window then treats as erased the data
qubits that the X decode of the same window corrected in its committed
rounds, each boundary pair widened. The X-basis records are the same with
CORR on or off, while the Z-basis records, the X frame, the Z-basis
observable and the decode counters (CLUSTERS, GROW_STEPS, WORST_CYC) can
differ. Software should set CORR when Y errors are about as likely as Z
errors, as under depolarizing noise. For independent X and Z flips it
should stay off, because there a corrected Z flip says nothing about an X
flip on the same qubit and the erased edges cost accuracy.

CORR is part of the set like every other field and applies at the next
packet under the epoch rule below. A change in mid-run therefore reaches
the first window that starts with a round accepted after the change opened,
and both bases of a window always run with the same CORR. As an example, at
distance 9 with W = 18 and windows starting at rounds 36 and 45, a write of
CORR 1 that lands between rounds 40 and 41 leaves the Z decode of the window
of rounds 36 to 53 without marks, although that window commits round 41.
The window from round 45 on is the first to take marks. BASIS and CORR share
byte 2 of the register, so a write that returns to a single basis clears
CORR in the same word.

LEAK turns on the leakage flags (specification, section "Leakage flags").
It changes the packet length, so like ERASURE it is a format field and
switches between runs. ERASURE and LEAK are independent: with both on a
packet carries the erasure flags and then the leakage flags, and the decoder
erases an edge when either asks for it. LEAK_ROUNDS counts every accepted
round with any leakage flag set inside the code, a data-qubit flag or a
measure-qubit flag, including a measure-qubit flag on a final round that the
decoder ignores. A round counts once it is written into the buffer, so a
round dropped for framing or overflow never counts. Bits past the code's
positions in a section are ignored and never count.

The block can also be built for a smaller largest distance and window (the
``MAX_DISTANCE`` and ``MAX_WINDOW`` parameters of ``kuf_top``). Such a build
also refuses with BAD_CONFIG a DIST above its ``MAX_DISTANCE`` or a WIN above
its ``MAX_WINDOW``, and its CONFIG and ACTIVE reset to DIST ``MAX_DISTANCE``
and WIN ``MAX_WINDOW``. For example, the build of distance 5 and W = 10
refuses distance 7 and W = 12 and resets to 0x00020A05. The 17 and 34 above
are the full-size values. A smaller build also buffers fewer rounds per
stream (16 at distance 5 and W = 10, see "Build sizes" in the unit interfaces
document), so it drops rounds for overflow sooner. No register shows the
build size, so software must know the build it runs on.

WEIGHTS
~~~~~~~

WEIGHTS holds the eight edge weights, one 4-bit field per basis and edge
class. The classes are physical orientations and are defined in the
specification, section "Edge classes and weights". With basis X 0 and Z 1
and classes NWSE 0, NESW 1, TIME 2 and BOUNDARY 3, field
``f = 4 * basis + class`` sits at bits ``4f + 3 : 4f``.

.. csv-table::
   :header: Bits, Basis, Class, Reset

   "3:0", X, NWSE, 2
   "7:4", X, NESW, 2
   "11:8", X, TIME, 2
   "15:12", X, BOUNDARY, 2
   "19:16", Z, NWSE, 2
   "23:20", Z, NESW, 2
   "27:24", Z, TIME, 2
   "31:28", Z, BOUNDARY, 2

A weight is 1 to 7. WEIGHTS only stages: it reads back all 32 bits as
written, and a write by itself changes no set, epoch or window. The next
CONFIG write takes the staged weights into its set together with its own
fields. If any field of WEIGHTS is 0 or 8 and above, that CONFIG write is
refused with BAD_CONFIG and changes nothing, and so is every later one until
WEIGHTS is rewritten. Otherwise the whole set, CONFIG fields and weights, is
checked and applied under the epoch rule below. A weights change is not a
format change, so a set that changes only weights opens its epoch at the
next packet, and a set with a format change takes its weights along to the
format switch.

To change the weights alone, software writes WEIGHTS and then writes CONFIG
again with its current value. ACTIVE then reads as before, because it shows
only the CONFIG fields of the newest epoch, but STATUS.PENDING shows that a
new set waits. No register reads back the weights of an epoch.

Writing WEIGHTS first and CONFIG second is the order to use. As an example,
the newest epoch is basis X with every weight 2, and software writes CONFIG
with basis Z and then WEIGHTS with 0x74777477. A packet accepted between the
two writes opens basis Z with every weight 2, the weights that were staged
when CONFIG was written, and the new weights reach no window until the next
CONFIG write. In the other order a packet between the writes still carries
the old epoch, and the first packet after the CONFIG write opens basis Z
with the new weights. In neither order does a packet see half a set.

Software chooses the weights from its noise model. The harness and the
reference model use the following rule, given here as an example. For basis
``b`` and class ``c`` with error probability ``p_c`` in parts per million
(an integer from 1 to 499,999),

``L_c = ln((1e6 - p_c) / p_c)`` and ``w_c = floor(7 * L_c / L_max + 0.5)``,
clamped to 1 to 7,

where ``L_max`` is the largest ``L_c`` of the four classes of basis ``b``,
all in double precision. Data errors of 0.2% (2,000 ppm) on NWSE, NESW and
BOUNDARY and measurement errors of 2% (20,000 ppm) on TIME give ``L`` of
6.213 for the three data classes and 3.892 for TIME. The weights are then 7,
7, 4 and 7 in each basis, and WEIGHTS is 0x74777477. The rule gives the
least likely class of a basis weight 7, so equal probabilities give every
weight 7 and not the reset value's every weight 2.

Configuration epochs
~~~~~~~~~~~~~~~~~~~~

The block keeps up to four whole sets (CONFIG fields and edge weights), the
epochs, and every round carries the epoch that is current when its first
beat is accepted. Every window is decoded under the epoch of its first
round, and an epoch never changes once it is open. So which window first
uses a new setting follows from the order of CONFIG writes and packets at
the ports, never from decode time or output backpressure. ACTIVE shows the CONFIG fields of the newest epoch and CONFIG
those of the last accepted set.

A valid set that differs from the newest epoch, in its CONFIG fields or its
weights, becomes the pending set (STATUS.PENDING) and replaces any set that
was pending before. A valid set equal to the newest epoch cancels the
pending set and opens nothing.

* A pending set that changes no format field (DIST, ERASURE, LEAK, STREAMS) opens
  a new epoch at the next packet whose first beat is accepted, on any stream,
  and that packet is the first round to carry it.
* A pending set that changes a format field waits whole, its other fields
  included, for the format switch. That is the first packet after every
  stream's last round was final (a stream's last round is its last packet
  that was accepted, dropped for overflow, or dropped for framing with the
  final mark, and a stream that has sent nothing since reset counts as
  final). The packet is framed with the new format and opens the new epoch.
  If all four epochs are still in use then, the packet is held
  (``s_axis_tready`` low) until one is free. This is the only case in which
  a packet waits on the epoch table.
* A format switch that moves DIST from 9 or below to 11 or above, or back,
  also holds its packet until no round accepted before it is still buffered,
  because the two ranges keep their rounds in different layouts over the
  same buffer rows. The rounds leave the buffer once the last basis of
  their last window has been decoded, and the packet can be taken from 5 to
  12 cycles after the end of that decode (as defined under "Registers").
  That is at the latest 8 cycles after the last beat of the last record of
  those rounds. It can also be earlier, even while ``m_axis_tready`` is held
  low and records of their last window still wait, so when the hold ends
  depends on decode time. A switch within one range (11 to 13, or 9 to 7) or
  one that changes only ERASURE, LEAK or STREAMS does not wait for the
  buffer.

An epoch is in use while a round that carries it has been accepted and has
neither been dropped nor had its last record sent, that is the last beat of
its record for the last basis of its window (the Z record with basis "both").
A set without a format change that needs a new epoch while all four are in
use is refused: STATUS EPOCH_FULL is set, and CONFIG, ACTIVE and the pending
set stay as they were. A set with a format change is never refused for this,
because the format switch may hold its packet.
Ingest never waits for a free epoch in the middle of a run, because the
epochs in use can only free up once rounds arrive that ingest would be holding
back. At distance 17 with W = 34, for example, a stream that gets a new
window size after each of its first four packets opens epochs 1, 2 and 3,
and the fourth write is refused, because epoch 0 is carried by rounds of a
window that cannot be decoded before round 33 arrives.

Timing at the ports is exact. A CONFIG write takes effect in cycle ``T``, the
cycle after the later of its AW and W handshakes, or the cycle after the
previous write's B handshake if that comes later. A WEIGHTS write takes
effect at the same point of its own handshakes.

* A packet whose first beat is accepted in a cycle up to and including ``T``
  does not see the write. One accepted in cycle ``T + 1`` or later opens it
  (if nothing replaced it), so a write that lands between a packet's first
  beat and its TLAST beat applies from the next packet.
* A round's last record counts as sent for the write when its last beat was
  transferred in cycle ``T - 3`` or earlier.
* A packet that opens a pending set in cycle ``T`` itself opens it as it was
  before the write, and the write is then checked against the new epoch.

As an example, streams 0 and 1 run at distance 9 with W = 18, basis both and
no stagger (epoch 0). Stream 1 has sent its final round and drains, and
stream 0 is in the middle of a run whose windows start at rounds 0, 9, 18,
27 and 36. After stream 0's round 40, software writes W = 10, and stream 0's
round 41 is the next packet, so it opens epoch 1 (W = 10, basis both). After
round 44 software writes basis X (the word W = 10, basis X), and round 45
opens epoch 2. The window of rounds 36 to 53 starts with a round of epoch 0,
so it is decoded as W = 18 in both bases and commits rounds 36 to 44, the
rounds of epoch 1 among them. The next window starts at round 45 and is
decoded under epoch 2, as W = 10 in the X basis. No window starts with a
round of epoch 1, so its settings never apply. Stream 1's last windows are
decoded under epoch 0 whenever they run, because their first rounds carry
epoch 0. Had software written both values before round 41, the second write
would have replaced the first, and round 41 would have opened the set of
W = 10 and basis X.

One outcome still depends on timing. A dropped final packet marks the newest
buffered round of its stream as the end of the run (specification, section
"Input"). If a window of that stream is formed before the mark arrives, the
window is decoded as formed and the mark ends the next one, and when windows
are formed depends on decode time. Software that needs a known end of run
sends the final mark on a packet that is accepted. Whether a set is refused
for EPOCH_FULL also depends on when the rounds of the older epochs have been
sent, which software sees at ``m_axis`` and in STATUS.

FRAME_SEL and FRAME_DATA
~~~~~~~~~~~~~~~~~~~~~~~~

.. csv-table::
   :header: Bits, Field, Meaning

   "3:0", WORD, "32-bit word of the frame, 0 to 9"
   8, PAULI, "0 the X frame, 1 the Z frame"
   "13:12", STREAM, stream

FRAME_DATA returns frame bits ``32 * WORD`` to ``32 * WORD + 31`` in
physical order ``r * d + c``, for the selection written last. Bits beyond
``d * d`` and words 10 to 15 read 0. The X frame collects X corrections (from
Z-basis windows) and the Z frame Z corrections (from X-basis windows). Both
frames and both observables of a stream restart from zero at the first
commit of each run, and they keep the previous run's values until then.

AXI4-Lite
~~~~~~~~~

The write address and write data can arrive in either order or together, and
the write takes effect when both have been accepted. The response follows it.
One write and one read are in flight at a time. A read returns the register
as it is when the read address is accepted.

Meeting requests
----------------

.. csv-table::
   :header: Requests in the same cycle or interval, Outcome

   "W1C write to STATUS and a new event of that flag", "the flag stays set (the event wins)"
   "CLR_COUNTERS and a counted event", "the counter reads 0 afterwards (the clear wins, the event is not counted)"
   "CONFIG write while a set is pending", "checked as any write: a valid set that differs from the newest epoch (weights included) replaces the pending set, a set equal to it cancels it, a refused set keeps it"
   "CONFIG write taking effect in the cycle a first beat is accepted", "the packet does not see the write; it opens the set that was pending before, if any, it already counts as a round of the epoch it carries, and the write is checked against the epoch it opens"
   "CONFIG write between a packet's first beat and its TLAST beat", "the packet keeps the epoch of its first beat, and the write applies from the next packet"
   "WEIGHTS write in the cycle a first beat is accepted, or while a set is pending", "staged only; the packet and the pending set keep the weights they had, and a later CONFIG write takes the new ones in"
   "WEIGHTS write followed at once by a CONFIG write", "the register block takes one AXI4-Lite write at a time, so the CONFIG write always takes the weights of a WEIGHTS write that came before it"
   "packet between a CONFIG write and a WEIGHTS write", "the packet opens the set of the CONFIG write, with the weights staged before that write, never half a set"
   "CONFIG write without a format change that needs a new epoch while all four are in use", "refused with EPOCH_FULL, nothing changes, no packet is held"
   "CONFIG write with BASIS 0 or 1 and CORR 1, including one that changes only BASIS of a correlated set", "refused with BAD_CONFIG, nothing changes"
   "CONFIG write that changes CORR between the X and the Z decode of a window", "both bases of the window keep the epoch of its first round, so its Z decode takes marks exactly when that epoch has CORR 1"
   "CONFIG write and the last record of a round of an older epoch", "the record counts as sent when its last beat was transferred three or more cycles before the write takes effect"
   "CONFIG write and the TLAST beat of a packet dropped for framing or overflow", "the packet counts as dropped when its TLAST beat was accepted one or more cycles before the write takes effect, so a write that takes effect in the TLAST cycle still finds the packet's epoch in use"
   "AXI4-Lite read and write in the same cycle", "the order is free, so a read of the written register may return the old or the new value; software waits for the write response when the order matters"
   "FRAME_DATA or OBSERVABLES read while a record is committed", "the order is free; the read returns the state before or after that record, never part of one"
   "FRAME_SEL write and FRAME_DATA read in the same cycle", "the order is free"
   "ROUND_PERIOD write during a round", "the order is free; the new period holds from the next round at the latest"
   "dropped final packet and a window of that stream that is already formed", "the formed window is decoded as it was formed and the end mark applies to the next one (this depends on decode time)"
   "windows of several streams ready in the same cycle", "served round robin, starting after the stream served last. The next window is picked as soon as the sequencer takes the current one, while that one decodes, and a stream is passed over while its previous window still decodes or still writes back the basis that the next window starts with. A window that becomes ready after the pick cannot displace it, and once the picked window is taken the next pick starts after the stream of that window"
   "format switch while all four epochs are in use", "the switching packet is held (``s_axis_tready`` low) until one is free"
   "format switch between DIST 9 or below and 11 or above while earlier rounds are buffered", "the switching packet is held (``s_axis_tready`` low) until none is buffered, which can be before their last records leave (see ""Configuration epochs"")"
   "output held (``m_axis_tready`` low) while rounds keep arriving", "decoding stops at the commit unit, the buffer fills, and later rounds are dropped for overflow; no record is lost"
   "reset while a packet, record or register access is in flight", "the transfer is abandoned; a new packet must start with its first beat after reset"
   "round with data-qubit leakage flags and the stream's next packet dropped for framing or overflow", "the flags erase the edges of the next accepted round of the stream; a dropped round neither takes them nor passes its own flags on"
   "CLR_COUNTERS in the cycle a flagged round is written into the buffer", "LEAK_ROUNDS reads 0 afterwards (the clear wins)"
