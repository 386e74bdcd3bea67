Random-access demodulator specification
=======================================

The random-access demodulator (``rdm_ra_top``) receives random-access
carriers, on which terminals send short bursts in slots without coordination,
so bursts collide. For each carrier it stores a frame of samples, decodes what
it can, regenerates every decoded burst, subtracts it from the stored frame and
tries again on what is left (successive interference cancellation, SIC). A
burst may be sent twice in a frame, so a burst decoded in a clean slot also
removes its replica from a slot where that replica collided.

The block is one clock domain (``clk``, 61.44 MHz) with one synchronous
active-low reset. It reuses the demodulator's channelizer, TCM decoder,
output unit and RAM wrappers, and their behaviour is the one given in the
Raichur-DEMOD specification (Channelizer, Trellis code, Interleaver, TCM
decoder, Output unit) unless this document says otherwise. Ports, registers
and the packet format are in the interface document (doc/ra_interface.rst).

The SIC engine is one datapath shared by all carriers. A frame's work is cut
into steps, one slot visit each, and carriers with a frame in SIC take steps
in turn. The order of one frame's steps and every value they compute depend
only on the frame's samples and the configuration it was collected with,
never on the other carriers, so a frame can be modelled alone and the model
is bit-exact per frame.

Builds
------

=================================  ============  ==========
parameter                          large         small
=================================  ============  ==========
carriers (``NUM_CAR``)             4             1
coefficient banks (``RA_BANKS``)   4             2
frame bank (2 × 12-bit samples)    8,192         8,192
banks per carrier                  2             2
output pool (``POOL_WORDS``)       2,048 words   512 words
=================================  ============  ==========

Air interface
-------------

A carrier runs at 2,400, 4,800 or 9,600 sym/s with the demodulator's
waveform: 8-DPSK with a 100% root-raised-cosine pulse of unit energy, the
16-state rate-2/3 TCM code with terminated blocks, and the R×C block
interleaver. Those are defined in the Raichur-DEMOD specification (Transmit
format, Trellis code, Interleaver).

Frame
~~~~~

A frame has N_S slots (2 to 16) of L_S symbols (48 to 128), with
N_S·L_S ≤ 2,048. It starts at the input sample whose stamp is the stamp of a
marked sample plus the carrier's frame offset O (input samples). The block
stores four samples a symbol, so stored sample n of a frame lies at n/4
symbols from its start and slot s starts at stored sample 4·s·L_S.

Burst
~~~~~

A burst is the carrier's sync word followed by one R×C interleaver block
that is one terminated codeword. The sync word has L_sync symbols (16 to 32)
of 2-bit values q, sent as m = 2q. Sync word and block form one differential
sequence, theta_k = theta_(k−1) + pi·m_k/4 with theta_(−1) = 0, for k from 0
to B − 1, where B = L_sync + R·C. The pulse peak of symbol 0 lies G + δ
symbols after the start of the burst's slot, where G ≤ 8 is the carrier's
guard and δ the terminal's timing error, \|δ\| ≤ G. Every burst fits its slot
with its guards, L_sync + R·C + 2G ≤ L_S. The carrier offset of a burst lies
within ±Rs/8.

Payload and header
~~~~~~~~~~~~~~~~~~

A block carries P = 2·(R·C − 2) payload bits. Coded symbol t (t < R·C − 2)
carries payload bits 2t (z1) and 2t + 1 (z2), as in the demodulator.
Bits 0 to 15 are the header, bits 16 to P − 17 the user data, and the last 16
the CRC. R·C ≥ 18, so every block holds the header and the CRC.

Header bit i is payload bit i:

=========  ==========  ==========================================================
bits       name        meaning
=========  ==========  ==========================================================
[1:0]      REPLICAS    1 or 2 copies of the burst in this frame
[3:2]                  zero, ignored by the receiver
[7:4]      SLOT_LO     the lower slot of the copies
[11:8]     SLOT_HI     the higher slot, equal to SLOT_LO with one copy
[15:12]                zero, ignored by the receiver
=========  ==========  ==========================================================

Both copies of a burst carry the same bits and come from the same terminal,
so they have the same δ and the same carrier offset, and differ in carrier
phase and, under fading, in channel gain.

A decoded burst passes the header check when REPLICAS equals the carrier's
configured replica count, the slot it was decoded in equals SLOT_LO or
SLOT_HI, and, with two replicas, SLOT_LO < N_S, SLOT_HI < N_S and
SLOT_LO ≠ SLOT_HI (with one, SLOT_LO = SLOT_HI). The other slot of the pair is the burst's twin.

CRC
~~~

The CRC register is 16 bits, set to 0xFFFF before bit 0. Each payload bit b
from 0 to P − 17 is taken in order: f = reg[15] ^ b, reg = reg << 1 (16 bits),
and reg ^= 0x1021 when f is 1. Payload bit P − 16 + j carries reg[15 − j].
The receiver runs the same register over all P bits and accepts the CRC when
it ends at zero.

Input and frame marks
---------------------

Samples are accepted and stamped as in the demodulator (Raichur-DEMOD
specification, Samples and stamps, Input overrun). TUSER bit 0 of a sample
marks it. When a marked sample is accepted, every enabled carrier latches the
start of its next frame at the sample's stamp plus the carrier's O. A marked
sample lost to input overrun marks nothing. The mark period of a carrier must
be at least one frame of that carrier, and O may be larger than the part of
the period that the frame leaves free (review W1), because a mark only latches
the start of the next frame and never cuts the frame in collection.

Channelizer
-----------

The channelizer is the demodulator's, with ``NUM_CH`` = ``NUM_CAR``. Carrier
c is channel c. Its coefficient banks, their locks and the marker that
restarts a channel's filters work as in the demodulator. The block sends a
carrier's channelizer a marker only when a commit or flush changes one of
the channelizer's own fields (enable, rate, frequency word, bank).

The block has no rate budget, because no receiver unit follows the
channelizer per carrier. Its minimum sample spacing is N_sweep + 16 cycles,
where N_sweep is the number of enabled carriers, and the sequencer's SIC
bound adds its own (SIC sequencer, Minimum sample spacing).

Frame collector (FCOL)
----------------------

The collector cuts each carrier's stream of 4-sps channelizer items into
frames and writes every frame into one of the carrier's two banks of the frame
store. It takes one item a cycle and never holds the channelizer back
(``in.ready`` is high in every cycle out of reset). Each carrier has its own
frame timer, frame number and pair of banks, and nothing one carrier does
changes the frames of another.

Stamps
~~~~~~

An item carries the low 16 bits s of the stamp of the newest input sample it
depends on. We extend it to 32 bits with ``mark.count`` (the stamp of the next
input sample to be accepted) in the cycle the item is presented::

   e = (count - ((count - s) mod 2^16)) mod 2^32

This is exact because an item is never more than 2^15 input samples older
than ``count``. A stamp e is at or after a stamp x when
(e − x) mod 2^32 < 2^31.

Frame marks
~~~~~~~~~~~

A mark (``mark.valid``) latches a start stamp for every carrier that is
enabled in that cycle::

   start[c] = (mark.stamp + O) mod 2^32

where O is ``cfg[c].offset`` of the active set in the mark's cycle. The mark
only latches the start of the next frame and never touches the frame in
collection. A carrier keeps one latched start. A mark that comes while a start
is still latched and not yet begun replaces it, and nothing is counted for the
replaced start. The offset must therefore be shorter than the mark period,
because otherwise every start is replaced before it begins and no frame ever
starts. A latched start is consumed by the frame it starts. While a carrier
is disabled it latches nothing and its latched start is cleared.

The latch is in force for every item that reaches the start decision in a
later cycle. Because the channelizer's delay is far longer than the
collector's, every item whose stamp is at or after the marked sample meets the
new start.

Frame start
~~~~~~~~~~~

Only DATA items of the carrier take part (``hdr.kind`` = DATA and
``hdr.ch`` = c). An APPLY marker item is ignored: it starts nothing, is not
stored and does not count as a sample. The first DATA item of an enabled
carrier whose stamp e is at or after the latched start is the first sample of
a frame. At that sample the collector consumes the latched start and gives the
frame the carrier's frame number, which then increments. Then the first of
these rules that applies decides the frame:

=====  ==========================================================  ==========
order  condition                                                   outcome
=====  ==========================================================  ==========
1      a retune is pending (see Retune)                            RETUNE
2      the sequencer holds both banks of the carrier               DROPPED
3      otherwise                                                   collected
=====  ==========================================================  ==========

A frame dropped at its start is dropped whole. It writes nothing, takes no
bank and no snapshot, and the carrier waits for its next latched start. A
collected frame takes a bank the sequencer does not hold. The preferred bank
is the one not handed over most recently (bank 0 after reset). If the
sequencer holds it, the other bank is used. With frames returned in order this
means the collector alternates between the two banks.

At a collected frame's first sample the collector takes the snapshot of
``cfg[c]`` (the active set in that cycle). N_S, L_S and the storage shift of
the snapshot govern the whole frame.

The frame number is 16 bits and wraps. It is 0 after reset and is held at 0
while the carrier is disabled, so the first frame started after reset or after
the carrier is enabled is number 0. Every frame started takes a number, frames
dropped at their start included.

Storage
~~~~~~~

A collected frame takes the N = N_S·L_S·4 DATA items of the carrier from its
first sample on, and item n (n = 0 .. N − 1) is written to address n of the
bank. Each rail x of the 16-bit item (I and Q alike) is stored as::

   y = sat(R(x, shift), 12)

with R and sat as defined under Arithmetic conventions and shift the
snapshot's storage shift (0 to 15). R is evaluated without overflow (17 bits
suffice). The word is y_I in bits [11:0] and y_Q in bits [23:12], both two's
complement. A sample in which either rail saturates gives one ``store_sat``
event for the carrier. Between frames the collector writes nothing.

After the frame's last sample (n = N − 1) the frame is complete. The
collector hands the bank to the sequencer with ``frame.done[c]``, the bank,
the frame number and the snapshot, and the carrier waits for its next latched
start. That start may already be latched, and the next frame then begins with
the first DATA item at or after it.

Short mark period
~~~~~~~~~~~~~~~~~

While a frame is in collection, a DATA item of the carrier whose stamp is at
or after the latched start ends that frame as SHORT. The SHORT frame is
dropped (its bank stays with the collector and is not handed over), and the
same item is the first sample of a new frame under the rules of Frame start.
The last sample of a frame is tested like any other, so a latched start at or
before it also gives SHORT. With a mark period of at least one frame and an
admitted configuration no frame is SHORT.

Flush and retune
~~~~~~~~~~~~~~~~

``cfg.flush[c]`` drops the frame in collection at once as CUT. Its bank stays
with the collector and its samples are overwritten by the next frame. The
flush leaves the latched start and a pending retune alone, and has no effect
when no frame is in collection. A flush in the same cycle as a DATA item of
the carrier acts first, so that item is handled as if the carrier were
between frames.

``cfg.retune[c]`` sets the carrier's pending retune. The next frame started,
in the cycle of the pulse or later, is dropped whole as RETUNE and clears it.
A retune never touches the frame in collection.

Collecting
~~~~~~~~~~

``cfg.collecting[c]`` is high in every cycle in which the carrier has a frame
in collection, and also in every cycle in which a DATA or APPLY item of the
carrier is at the start decision, whether or not it starts a frame. It is
therefore high in the cycle of a frame's first sample, and control, which
changes ``cfg[c]`` only at the end of a cycle in which ``collecting[c]`` was
low, never changes the set that a frame's snapshot takes or that governs a
frame in collection.

Bank ownership
~~~~~~~~~~~~~~

Each of a carrier's two banks is held by the collector or by the sequencer. A
bank goes to the sequencer at its frame's hand-over and comes back with
``frame.release_bank[c]`` and ``frame.release_which[c]``. A returned bank can
take a frame whose first sample comes in a later cycle. The collector writes
only a bank it holds, and hands over a bank only once per frame.

Drop events
~~~~~~~~~~~

Every dropped frame gives exactly one drop event (``evt.drop_valid``) with its
carrier, status and frame number:

========  =====================================================
status    cause
========  =====================================================
CUT       a flush dropped the frame in collection
SHORT     a latched start fell inside the frame in collection
RETUNE    the first frame started after a retune
DROPPED   the sequencer held both banks at the frame's start
========  =====================================================

Every frame started is therefore either handed over or reported dropped,
exactly once. One event leaves per cycle. The events of one carrier leave in
frame number order, and the order between carriers is free. An event leaves
within 3·NUM_CAR + 2 cycles of the item or flush that caused it.

Timing
~~~~~~

=================================================  ===================
step                                               cycles
=================================================  ===================
item presented to its write at the frame store     3
frame's last item presented to ``frame.done``      3
item or flush to its drop event                    2 to 3·NUM_CAR + 2
=================================================  ===================

``frame.done`` is high in the cycle in which the frame's last sample is
presented to the frame store, which writes it at the end of that cycle, so a
read of the bank presented in any later cycle sees the whole frame. The
collector has no step budget of its own, because it streams one item a cycle
and takes no part in the SIC steps.

Reset
~~~~~

After reset no frame is in collection, no start is latched, no retune is
pending, both banks of every carrier are held by the collector, every frame
number is 0 and the preferred bank is 0. No drop event is pending.
``in.ready`` is low in the first cycle after reset and high from the second
on, so no item is taken in that cycle. The channelizer, which leaves reset
with the collector, has no item to give by then.

Frame store (FBUF)
------------------

The frame store holds two banks per carrier (banks 2c and 2c + 1 of carrier
c), each of FS_DEPTH = 8,192 words of 24 bits in the format above. Every bank
has one write port and one read port a cycle. The collector writes the bank it
collects into, and the SIC port reads and writes the bank that ``sel.car``
and ``sel.bank`` name, which the sequencer holds. The two never meet on a
bank. Nothing depends on RAM contents after reset, because a bank is fully
written before the sequencer gets it and every read outside the frame gives
zero.

SIC port
~~~~~~~~

The three SIC users (detector, demodulator, canceller) have one port each, and
only the port that ``sel.user`` names (0, 1 or 2) is served. The others must
be idle, and ``sel.user`` = 3 serves none. Only the canceller writes.

A read presented in cycle t (``rd_en`` with the signed address a) returns its
data in cycle t + 2 (FS_RD_LAT):

* the word at address a of the selected bank, if 0 ≤ a < ``sel.length``;
* exactly zero otherwise, whatever the bank holds there.

``sel.length`` is N_S·L_S·4 of the frame in SIC. The bank, ``sel.length`` and
the address are taken in cycle t. A write (``wr_en``) in cycle t stores
``wr_data`` at ``wr_addr`` of the selected bank at the end of cycle t, so a
read presented in cycle t + 1 or later sees it. A read and a write of the same
address in the same cycle are not allowed. Read data is held from one read to
the next, and is zero after reset until the first read returns. The port
takes a read or write in the first cycle after reset. The RAM contents are
not cleared by reset.

SIC sequencer (SEQ)
-------------------

The sequencer owns every bank that the collector has handed over and runs the
SIC steps of the frames in them. It holds at most two frames per carrier: the
frame in SIC and one waiting frame. It takes every hand-over, and it keeps the
frame number and the configuration snapshot of each frame by bank.

Frames and turns
~~~~~~~~~~~~~~~~

A frame enters SIC when it is handed over and its carrier has no frame in SIC,
or when the carrier's frame in SIC leaves and this frame was waiting. On entry
every slot 0 .. N_S − 1 is dirty, the pass count is 1 and the next slot is 0.

The engine runs one turn at a time. A turn serves the carrier that follows the
carrier of the previous turn in ascending order, wrapping at NUM_CAR, among
the carriers that have a frame in SIC. A turn is one step (a slot visit) of
that frame, or the end of the frame when it has been flushed. Because every
carrier keeps its own dirty bits, pass count, next slot and resolved table,
the steps of a frame and their order depend only on its samples and its
snapshot, and the model can run each frame alone.

Slot visit
~~~~~~~~~~

A visit of slot s in pass p runs these phases strictly one after the other:

1. The slot's dirty bit is cleared. At the frame's first visit the acceptor
   gets ``frame_start`` for the carrier, which clears its resolved table.
2. DET runs on slot s and returns n candidates (0, 1 or 2), strongest first.
   The frame's candidate count grows by n.
3. For candidate i = 0 .. n − 1, in order:

   a. The acceptor gets ``start`` with the carrier, the frame number, s, p,
      candidate i and the snapshot.
   b. DEM runs on candidate i, with the candidate's pos and freq as DET gave
      them, on the bank as it stands (after the cancellations of the earlier
      candidates of this visit).
   c. The acceptor judges the decoded burst. OK adds one to the frame's
      decodes, CRC and HEADER add one to its errors, DUP adds one to its
      duplicates.
   d. On OK only, CAN runs with own slot s, candidate i (the detector's
      estimates) and, with two replicas, the twin slot that the acceptor
      found in the header. When CAN is done, the slots below become dirty,
      each only where it lies in 0 .. N_S − 1.

Slots set dirty by a cancellation:

==========================  =============================
slot                        when
==========================  =============================
s                           always
s − 1                       ``touch_prev``
s + 1                       ``touch_next``
twin                        twin valid
twin − 1                    twin valid and ``twin_touch_prev``
twin + 1                    twin valid and ``twin_touch_next``
==========================  =============================

Only one of DET, DEM and CAN uses the SIC port at a time. The sequencer names
the user on the frame store's select port for each phase, together with the
carrier, the bank and the frame length N_S·L_S·4.

Passes and the end of a frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After every step the sequencer decides the next slot of the frame from its
dirty set D (as left by the step's cancellations) and the visited slot s:

* If the frame has been flushed, it ends with FLUSHED.
* Otherwise, if D holds a slot above s, the next visit is the lowest such
  slot, in the same pass.
* Otherwise, if D is empty, the frame ends with DONE.
* Otherwise, if p < I_MAX, pass p + 1 begins and its first visit is the lowest
  slot in D.
* Otherwise the frame ends with CAPPED.

A slot set dirty above the visited slot is therefore visited later in the same
pass, and a slot at or below it in the next pass. A pass visits every slot at
most once, so a frame takes at most I_MAX·N_S steps.

When a frame ends, the sequencer reports it to control and returns its bank
to the collector in the same cycle. If a frame of the carrier was waiting, it
enters SIC in the cycle before.

=====================  =========================================================
report field           value
=====================  =========================================================
``frame_car``          carrier
``frame_number``       frame number given at the hand-over
``frame_status``       DONE, CAPPED or FLUSHED
``frame_passes``       passes begun (1 .. I_MAX), 0 for a frame flushed before
                       its first step
``frame_candidates``   sum of the visits' candidate counts
``frame_decodes``      OK outcomes
``frame_errors``       CRC and HEADER outcomes
``frame_duplicates``   DUP outcomes
=====================  =========================================================

The four counts are 8 bits and saturate at 255. A frame can reach 256
candidates (2 a visit, 16 slots, 8 passes), so the candidate count is the
only one that can saturate in practice. ``busy`` of a carrier is high from the
cycle after a hand-over that finds no frame of the carrier in SIC until the
cycle of the last held frame's report, inclusive, so it also covers a waiting
frame.

Flush
~~~~~

A flush of a carrier marks every frame of the carrier that the sequencer holds
at the end of that cycle, including a frame handed over in the same cycle.
Frames handed over later are not marked, and neither is a frame whose report
follows in the next cycle.

* A marked frame in SIC that is in the middle of a step finishes the step,
  including any cancellation, and then ends with FLUSHED.
* A marked frame in SIC between steps ends with FLUSHED at its carrier's next
  turn, without a further step.
* A marked waiting frame enters SIC when the frame ahead of it leaves, and
  ends with FLUSHED at its carrier's next turn, without a step. Its report has
  zero passes and zero counts.

Every frame taken from the collector therefore leaves with exactly one report
and one bank return, and a flushed waiting frame is counted once, like any
other frame report. Bursts already delivered stay delivered, and the
acceptor's table of a flushed frame is cleared at the next frame's first
visit.

Step budgets and the SIC bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit has a worst-case cycle count for its part of a step (rdm_ra_pkg,
L_S in symbols, RC = R·C):

=====  =============================  ==========================================
unit   budget                         measured from, to
=====  =============================  ==========================================
DET    8·L_S + 1,024                  visit accepted, ``visit.done``
DEM    8·L_S + 512                    request accepted, ``dem.done``
DEC    3·RC + 256                     ``dem.done``, CLOSE at the acceptor
ACC    RC + 128                       CLOSE in, ``acc.result`` (ready sink)
CAN    40·L_S + 2,048                 request accepted, ``can.done`` (own and
                                      twin together)
SEQ    256                            the sequencer's own cycles in a step
=====  =============================  ==========================================

With at most two candidates a visit, a step of a frame with slot length L_S
and block size RC takes at most::

   step(L_S, RC) = 8·L_S + 1,024 + 256
                 + 2·(8·L_S + 512 + 3·RC + 256 + RC + 128 + 40·L_S + 2,048)

   S_MAX = step(128, 112) = 21,376 cycles

S_MAX is the longest step of any admitted configuration, because
L_sync + RC + 2G ≤ L_S gives RC ≤ 112 at L_S = 128. The sequencer's own
cycles in a step, outside the units' phases, were at most 25 in simulation
(two candidates, both accepted and cancelled) against its 256.

Between two turns of a carrier every other carrier takes at most one turn,
and a turn that ends a flushed frame is shorter than a step. A frame therefore
leaves SIC at most::

   B = I_MAX·N_S·(step(L_S, RC) + (NUM_CAR − 1)·S_MAX)

cycles after it enters SIC, whatever the other carriers carry. The bound uses
only the frame's own snapshot and the build. Control admits a set only if B
fits its frame period, and then every frame leaves SIC before its carrier's
next frame is complete, so no waiting frame and no dropped frame occurs in
steady state.

Minimum sample spacing
~~~~~~~~~~~~~~~~~~~~~~

A frame lasts N_S·L_S·D input samples, with D = 614,400/Rs (256, 128 or 64
input samples a symbol at 2,400, 4,800 or 9,600 sym/s). At a spacing of S
cycles an input sample, the SIC bound holds a frame's bank no longer than a
frame period when::

   S ≥ S_sic = ceil(I_MAX·(step(L_S, RC) + (NUM_CAR − 1)·S_MAX) / (L_S·D))

N_S cancels. Admission at 100 cycles a sample guarantees S_sic ≤ 100 for every
admitted set. A testbench that strobes faster must keep S at least the largest
S_sic of the enabled carriers' sets and at least the channelizer's minimum
spacing. Some values:

=========  =====  ===  =====  ===========  =========================
NUM_CAR    L_S    RC   I_MAX  Rs (sym/s)   S_sic (cycles a sample)
=========  =====  ===  =====  ===========  =========================
4          128    112  8      9,600        84
4          64     40   8      9,600        153 (refused)
4          48     30   4      9,600        100
4          128    112  8      2,400        21
1          128    112  8      9,600        21
1          48     18   8      9,600        33
=========  =====  ===  =====  ===========  =========================

Reset
~~~~~

Reset returns nothing and reports nothing: the sequencer holds no bank and no
frame after reset, and the collector starts from both banks free. The control
outputs of every interface are low during reset and in the first cycle after
it.

Detector (DET)
--------------

The detector finds up to two bursts in one slot of the frame in SIC. It
filters the samples around the slot's timing range with the matched filter,
forms differential products one symbol apart, and correlates them with the
sync word at every quarter-symbol position. A position qualifies when the
correlation is large against the sum of the products' magnitudes, and the
strongest qualifying positions become candidates with a fine timing and a
carrier offset. Every step below is integer arithmetic, and the detector's
result depends only on the frame's samples and the visit's configuration.

Notation
~~~~~~~~

The visit gives the slot s and the configuration snapshot. We write
L_S = ``slot_len``, N_S = ``num_slots``, G = ``guard``, L = ``sync_len``,
thr = ``det_thr`` and q_i = ``sync[2i+1:2i]`` for sync symbol i. Shifts
written ``>>`` are arithmetic shifts of two's-complement values, so they
round towards minus infinity. mag(a, b) is the magnitude approximation::

   mag(a, b) = max(|a|, |b|) + ((3·min(|a|, |b|)) >> 3)

It is a norm that does not change when a or b is negated or the two are
swapped, so the magnitude of a sum of rotated products never exceeds the sum
of their magnitudes by more than the floor's loss.

Window
~~~~~~

Let b = 4·L_S·s, the slot's first stored sample. The detector evaluates
P = 8G + 5 positions j = 0 .. P − 1. Position j puts the pulse peak of the
first sync symbol at stored sample b + j − 2. Positions 2 .. 8G + 2 are the
timing range (δ from −G to +G in quarter symbols), and the two positions on
each side serve only the fine timing.

The detector reads the N = 8G + 4L + 33 stored samples b − 18 .. b + 8G + 4L
+ 14 in ascending order, one a cycle, through the SIC port. It never writes.
Every address outside the frame [0, 4·N_S·L_S) reads as zero, so nothing
wraps around the frame. Sample n is x_n = I + jQ with the 12-bit signed
fields of the stored word ([11:0] I, [23:12] Q).

Matched filter and differential products
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

There are U = 8G + 4L + 1 filter outputs y_u, u = 0 .. U − 1, and y_u belongs
to sample b − 2 + u. For each rail separately::

   acc_u = Σ_{t=0..32} MF_TAP[t]·x_(b−18+u+t)      (exact)
   y_u   = (acc_u + 2^12) >> 13                    (round half up)

The detector, the burst demodulator and the canceller share two tables of
16-bit signed values, the pulse PULSE at 1/64 symbol and the matched filter
MF_TAP at 4 samples a symbol. With g the 100% root-raised-cosine pulse of unit
energy, in symbols::

   PULSE[i]  = round(2^15·g((i − 256)/64) / sqrt(Σ_{n=−16..16} g(n/4)²))   i = 0 .. 512
   MF_TAP[t] = PULSE[16·t]                                                t = 0 .. 32

The sum of the taps' magnitudes is 73,265, so \|y\| ≤ 18,316 and y fits 16
signed bits without saturation.

For u ≥ 4 the differential product is d_u = y_u·conj(y_(u−4)) with both
parts shifted::

   d_u.re = (y_u.re·y_(u−4).re + y_u.im·y_(u−4).im) >> 8
   d_u.im = (y_u.im·y_(u−4).re − y_u.re·y_(u−4).im) >> 8

Both parts fit 24 signed bits (\|d\| ≤ 2,620,915). We write A_u = mag(d_u.re,
d_u.im).

Correlation and threshold
~~~~~~~~~~~~~~~~~~~~~~~~~

The sync word's symbol i turns the carrier by q_i·90° against symbol i − 1.
The reference removes that turn by rot(z, q) = z·(−j)^q, which only swaps and
negates:

=====  ===================  ===================
q      rot(z, q).re         rot(z, q).im
=====  ===================  ===================
0      z.re                 z.im
1      z.im                 −z.re
2      −z.re                −z.im
3      −z.im                z.re
=====  ===================  ===================

For every position j (exact sums, order free)::

   C_j = Σ_{i=1..L−1} rot(d_(j+4i), q_i)
   T_j = Σ_{i=1..L−1} A_(j+4i)
   F_j = mag(C_j.re, C_j.im)

C_j fits 29 signed bits per part, T_j and F_j fit 29 unsigned bits.

Position j is eligible when 2 ≤ j ≤ 8G + 2, T_j > 0 and 256·F_j ≥ thr·T_j.
The test is the normalized metric F/T ≥ thr/256 without a divide, and it does
not depend on the signal level or the carrier offset.

Candidates
~~~~~~~~~~

* The first candidate is the eligible position with the largest F_j. Among
  equal F_j the lowest j wins.
* The second candidate is the eligible position with the largest F_j among
  those with \|j − j_1\| ≥ 4, where j_1 is the first candidate. Among equal
  F_j the lowest j wins.
* ``count`` is 0 when no position is eligible, 1 when no eligible position
  lies four or more positions from the first, and 2 otherwise.
* ``cand[0]`` is the first candidate and ``cand[1]`` the second. An entry
  past ``count`` is all zero.

We rank by F rather than by F/T. Near the true timing of a clean burst F/T is
flat and saturates, and a window that holds only the pulse tails of a burst
before it has a ratio close to one at a millionth of the burst's energy. F
picks the real peak in both cases, and the threshold on F/T still keeps
noise out.

Fine timing
~~~~~~~~~~~

The fine timing is taken around the local peak of F next to the candidate's
position j::

   p = j
   if F_(j−1) > F_p then p = j − 1
   if F_(j+1) > F_p then p = j + 1

With a = F_(p−1), m = F_p, c = F_(p+1), ``den = 2m − a − c`` (signed) and
``num = |c − a|``, the fraction k in 1/16 of a position (1/64 symbol) is::

   if den ≤ 0:  k = 0
   else:        k = number of n in 1 .. 8 with 16·num ≥ (2n − 1)·den
   if c < a:    k = −k

This is the vertex of the parabola through the three points, rounded half
up on its magnitude and limited to half a position, solved by comparisons.
The candidate's timing is::

   pos = max(0, 16·(b + p − 2) + k)

in 1/64 symbol from the frame start. The limit at zero only acts in slot 0.

Carrier offset
~~~~~~~~~~~~~~

The offset is the angle of C_j (at the candidate's position j, not p), found
by a vectoring CORDIC of 16 iterations with the angle in 2^-22 cycle:

1. X = C_j.re, Y = C_j.im, Z = 0. If X < 0 then X = −X, Y = −Y,
   Z = 2^21.
2. For i = 0 .. 15 with A_i from the table below: if Y < 0 then
   ``X, Y, Z = X − (Y >> i), Y + (X >> i), Z − A_i``, else
   ``X, Y, Z = X + (Y >> i), Y − (X >> i), Z + A_i`` (both updates use the
   old X and Y). X and Y need 32 signed bits, Z 24.
3. ``freq = ((Z + 32) >> 6)`` taken modulo 2^16 as a signed 16-bit value, in
   2^-16 cycle a symbol.

A_i = round(2^22·atan(2^-i)/(2π)) for i = 0 .. 15:

======  ======  ======  ======  ======  ======  ======  ======
i = 0   1       2       3       4       5       6       7
======  ======  ======  ======  ======  ======  ======  ======
524288  309505  163534  83012   41667   20854   10430   5215
======  ======  ======  ======  ======  ======  ======  ======

======  ======  ======  ======  ======  ======  ======  ======
i = 8   9       10      11      12      13      14      15
======  ======  ======  ======  ======  ======  ======  ======
2608    1304    652     326     163     81      41      20
======  ======  ======  ======  ======  ======  ======  ======

Metric
~~~~~~

``metric`` is the normalized correlation at position j in 1/65,536, used for
ordering in status only: 65,535 when F_j ≥ T_j, otherwise
floor(65,536·F_j / T_j), found by a restoring shift-subtract division of 16
steps.

Visit handshake and cycle count
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A visit is accepted on a rising edge with ``visit.valid`` and ``visit.ready``
both high, and the detector takes the slot and the snapshot fields it needs
on that edge. ``visit.ready`` is low in reset and in the first cycle after
it, and low from acceptance until ``visit.done``. ``visit.done`` is high for
one cycle, and ``count`` and ``cand`` are valid with it and held until the
next visit is accepted. The SIC port is read only between acceptance and
``visit.done``.

The cycles from the accepting edge to the cycle in which ``visit.done`` is
high are exactly::

   T = (8G + 4L + 33) + (2G + 2)·(L − 1) + 25 + 38·count

The first term is the window reads, the second the correlation of the
positions in groups of four (one term a cycle, L − 1 terms a group), and the
last the fine timing, offset and metric of each candidate. T does not depend
on L_S or on the samples beyond ``count``.

=========================  ===========  ======================================
case                       T, cycles    budget 8·L_S + 1,024
=========================  ===========  ======================================
G 8, L 32, two candidates  884          1,552 at L_S = 66, the smallest slot
                                        that admits G 8 and L 32
G 8, L 32, no candidate    808          1,552
G 0, L 16, one candidate   190          1,408 at L_S = 48
=========================  ===========  ======================================

884 cycles is the largest T of any admitted configuration, and it is below
the smallest budget (1,408 cycles at L_S = 48), so the detector meets its
budget with at least 524 cycles to spare. The unit testbench measured these
counts, and the bound checker asserts the budget on every visit.

Accuracy
~~~~~~~~

We checked these choices on clean bursts: each burst is shaped in floating
point with the RRC pulse of the transmitter model, given a random δ, phase
and offset up to ±Rs/8, and rounded to 12 bits, and then the integer steps
above run on it. Over 200 bursts per setting:

=============  ===========  ==================  ===========================
setting        peak level   timing error, max   offset error, max
=============  ===========  ==================  ===========================
L 32, G 8      600 counts   0.017 symbol        4.5e-4 cycle a symbol
L 16, G 8      600 counts   0.022 symbol        8.1e-4 cycle a symbol
L 32, G 2      600 counts   0.019 symbol        5.5e-4 cycle a symbol
L 16, G 4      100 counts   0.023 symbol        8.0e-4 cycle a symbol
=============  ===========  ==================  ===========================

The timing error stays well under 1/16 symbol and the offset error under
1e-3 cycle a symbol. The offset error comes from the intersymbol
interference of the untranslated matched filter at large offsets, not from
the word widths.

Front end (FE)
--------------

The front end turns a run of stored samples into matched-filter outputs at a
burst's symbol instants. It de-rotates the samples by the burst's carrier
offset, filters them with the 33-tap matched filter at 4 samples a symbol and
interpolates the filter output at 1/64 symbol with a cubic Lagrange (Farrow)
interpolator. The demodulator and the canceller each have their own instance
(``rdm_ra_front``). Every step below is exact, with the arithmetic
conventions of the specification.

A request carries:

=============  ======  ====================================================
field          bits    meaning
=============  ======  ====================================================
``req_pos``    18      P, pulse peak of burst symbol 0 in 1/64 symbol from
                       the frame start
``req_freq``   16      F, carrier offset in 2^-16 cycle a symbol, signed
``req_first``  8       k0, first symbol to produce
``req_count``  8       K, number of symbols, 1 or more
=============  ======  ====================================================

Symbol k peaks at ``P + 64·k``. Because the sample spacing is 16 steps of
1/64 symbol, every symbol of a request has the same fractional position
``mu = P mod 16`` and sits at sample ``i_k = (P >>> 4) + 4·k``.

Samples read
~~~~~~~~~~~~

The front end reads the 4·K + 32 stored samples ``n = n0 .. n0 + 4·K + 31``
with ``n0 = (P >>> 4) + 4·k0 − 17``, in ascending order, one a cycle. Sample
n is ``x_n = (I, Q)``, the stored 12-bit rails, and reads zero for n outside
``[0, 4·N_S·L_S)``. The store gives these zeros, so the front end needs no
frame length. Addresses are 15 bits signed, which holds every sample of a
legal request (P < 2^17 and k0 + K ≤ 256).

De-rotation
~~~~~~~~~~~

Sample n is turned back by the phase

* ``phi_n = (F·(16·n − P)) mod 2^22``, in 2^-22 turn.

The phase is zero at the peak of symbol 0 (the position P itself, which may
fall between samples), so the rotation of the canceller's regenerated burst
uses ``rho = P`` for a front end pass at P. The front end starts from
``phi_n0 = (F·(64·k0 − 272 − mu)) mod 2^22`` and adds ``16·F`` modulo 2^22
for each later sample, which gives the same values.

The rotation is the demodulator's mixer rotator (Channelizer, NCO and mixer)
fed with four times the stored rails:

1. ``theta = phi_n >>> 4`` (18 bits of a turn), quadrant ``q = theta >>> 16``.
   With ``(a, b) = (4·I, 4·Q)``, the start point ``(x0, y0)`` is
   ``(a, b)``, ``(b, −a)``, ``(−a, −b)`` or ``(−b, a)`` for q = 0, 1, 2, 3.
2. ``X = 4·x0``, ``Y = 4·y0`` and ``Z = −16·(theta mod 2^16)``.
3. For i = 0 to 15: if Z ≥ 0 then ``X, Y, Z = X − (Y >>> i), Y + (X >>> i),
   Z − A_i``, otherwise ``X, Y, Z = X + (Y >>> i), Y − (X >>> i), Z + A_i``,
   all from the values before the step, with A_i = 524288, 309505, 163534,
   83012, 41667, 20854, 10430, 5215, 2608, 1304, 652, 326, 163, 81, 41, 20.
4. ``r_n = (R(X, 2), R(Y, 2))``.

The rotator has the CORDIC gain 1.64676, which the interpolation weights
take out. ``|r_n|`` stays below 19,085 on each rail, so r is carried in
16 bits.

Matched filter
~~~~~~~~~~~~~~

``y_n = R(Σ_t MF_TAP[t]·r_(n−16+t), 15)`` for t = 0 .. 32, on each rail, with
``MF_TAP`` of the pulse tables (see Detector). The sum is exact (below
2^31) and ``|y_n|`` stays below 42,673, so y is 17 bits signed. The filter produces ``y_n`` for
``n = n0 + 16 .. n0 + 4·K + 15``, that is from ``i_k0 − 1`` to
``i_(k0+K−1) + 2``.

Interpolation
~~~~~~~~~~~~~

The cubic Lagrange weights at ``u = mu/16`` on the four points
``i_k − 1 .. i_k + 2`` are exact multiples of 2^-14:

* ``W0 = −2·mu·(mu − 16)·(mu − 32)/3``
* ``W1 = 2·(mu + 16)·(mu − 16)·(mu − 32)``
* ``W2 = −2·(mu + 16)·mu·(mu − 32)``
* ``W3 = 2·(mu + 16)·mu·(mu − 16)/3``

(every product is a multiple of 3). The front end uses them with the rotator's
gain taken out, ``V_j = R(W_j·19898, 15)``, where 19,898 is round(2^15/1.64676):

====  ======  ======  ======  ======
mu    V0      V1      V2      V3
====  ======  ======  ======  ======
0     0       9949    0       0
1     −188    9600    640     −103
2     −340    9181    1312    −204
3     −458    8699    2008    −300
4     −544    8161    2720    −389
5     −601    7575    3443    −468
6     −632    6947    4168    −534
7     −638    6285    4888    −587
8     −622    5596    5596    −622
9     −587    4888    6285    −638
10    −534    4168    6947    −632
11    −468    3443    7575    −601
12    −389    2720    8161    −544
13    −300    2008    8699    −458
14    −204    1312    9181    −340
15    −103    640     9600    −188
====  ======  ======  ======  ======

The symbol is

* ``m_k = R(V0·y_(i_k−1) + V1·y_(i_k) + V2·y_(i_k+1) + V3·y_(i_k+2), 14)``

on each rail, for k = k0 .. k0 + K − 1. ``|m_k|`` stays below 32,390, so m is
16 bits signed (``FE_W``) and nothing saturates.

Scale
~~~~~

The rotator gain (4 × 1.64676 on the stored rails) and the weights
(0.60724 × 2^-14) together leave m_k at four times the matched-filter output
of the stored samples, to within 2^-13. In other words m_k has two fractional
bits over the stored samples' scale (``M_FRAC = 2``). A lone burst symbol of
unit-energy pulse and amplitude A (stored units) gives ``|m_k| ≈ 4·A`` at the
exact timing.

Handshake and timing
~~~~~~~~~~~~~~~~~~~~

================  ===  ========================================================
port              dir  meaning
================  ===  ========================================================
``req_valid``     in   request offered
``req_ready``     out  front end idle, a request is accepted when both are high
``req_pos``       in   P
``req_freq``      in   F
``req_first``     in   k0
``req_count``     in   K
``fs_rd_en``      out  read strobe of the frame store port
``fs_rd_addr``    out  sample n, 15 bits signed
``fs_rd_data``    in   ``{Q, I}`` of sample n, 2 cycles after the address
``out_valid``     out  one symbol
``out_index``     out  k of the symbol
``out_i``         out  Re m_k, 16 bits signed
``out_q``         out  Im m_k, 16 bits signed
``done``          out  one cycle, the request is finished
================  ===  ========================================================

The request fields are taken in the accepting cycle. ``req_ready`` is low
from the cycle after acceptance until ``done``, and high again in the cycle
of ``done``, so a new request may be accepted in that cycle. The reads take
4·K + 32 consecutive cycles from the second cycle after acceptance, and the
front end never writes. The symbols come out in order of k, exactly one every
4 cycles and never stalled, so a user must take every ``out_valid``. The first
``out_valid`` comes 65 cycles after acceptance and ``done`` one cycle after
the last, so a request takes 4·K + 62 cycles from acceptance to ``done``.
A reset returns the front end to idle with no symbol or ``done`` after it.

Burst demodulator (DEM)
-----------------------

The demodulator turns a detector candidate into soft symbols for the decoder.
It runs the front end (Front end section) over the whole burst, forms the
differential products of adjacent symbols, scales them by a power of two
taken from the sync word's energy, limits them to the decoder's soft width
and writes the payload column-wise into a burst deinterleaver of its own.
It then queues the block to the decoder as one OPEN, BLOCK and CLOSE. Every
step below is exact, with the arithmetic conventions of the specification.

Notation for one command: ``L = cfg.sync_len``, ``R = cfg.rows``,
``C = cfg.cols``, ``N = R·C`` and ``K = L + N``. The admission rules keep
``K ≤ L_S − 2·G ≤ 128``.

Soft symbols
~~~~~~~~~~~~

1. Front end pass with ``P = cand.pos``, ``F = cand.freq``, ``k0 = 0`` and
   K symbols, giving ``m_k = (mi_k, mq_k)`` for k = 0 .. K − 1.
2. Energy of the first 16 sync symbols,
   ``E = Σ (mi_k² + mq_k²)`` over k = 0 .. 15 (unsigned, below 2^35). Every
   sync word has at least 16 symbols, so E never includes payload.
3. Scale ``sh = max(bitlen(E) − 9, 0)``, where ``bitlen(0) = 0``. The mean
   symbol energy is E/16, so a nominal product below has a magnitude of 16 to
   32 after the scale.
4. For each payload symbol k = L .. K − 1, the differential product with the
   symbol before it (the first uses the last sync symbol):

   * ``di = mi_k·mi_(k−1) + mq_k·mq_(k−1)``
   * ``dq = mq_k·mi_(k−1) − mi_k·mq_(k−1)``

   Both are exact and below 2^31 in magnitude.
5. ``d1 = sat(R(d, sh), 13)`` on each rail.
6. Angle-keeping limit, as in the Doppler and differential detector: with
   ``mx = max(|d1i|, |d1q|)`` and ``k = max(bitlen(mx) − 6, 0)``, the soft
   symbol is ``(si, sq) = (sym(R(d1i, k), 63), sym(R(d1q, k), 63))``. Both
   rails share the shift, so a strong symbol keeps its angle.

The fade tag of every soft symbol is 0.

Deinterleaver
~~~~~~~~~~~~~

The burst deinterleaver holds two halves of 256 words in the demodulator's
deinterleaver word: the fade tag in bit 15, si in bits 14 to 8, sq in bits 7
to 1 and zero in bit 0. Payload symbol ``i = k − L`` is written at row
``i mod R`` and column ``i div R`` of the burst's half (address
``{half, row, col}`` with 4 bits each), as the demodulator's framer does.
Words of the half outside the R × C block are not written and keep older
contents, which the decoder never reads.

The decoder reads through ``rdm_dil_rd_if`` (``half``, ``row``, ``col``),
with the data two cycles after the address. The channel field of the read is
ignored, because one burst is in the engine at a time.

The first burst after reset uses half 0 and every later burst the other half
from its predecessor. The steps of a frame are serial, so the sequencer
gives the demodulator its next candidate only after the acceptor has the
decoded block, and the decoder has finished reading the half by then. The
alternation adds one burst of margin to that rule, and a write to the half
that the decoder reads in the same cycle is an assertion failure.

Decoder jobs
~~~~~~~~~~~~

Every command queues three jobs, in this order, on ``rdm_frm_dec_if``:

=========  ========================================================
job        fields
=========  ========================================================
OPEN       ``hdr``
BLOCK      ``hdr``, ``half`` of the burst, ``rows = R``, ``cols = C``
CLOSE      ``hdr``, ``cause = NORMAL``
=========  ========================================================

``hdr.ch`` is the command's carrier, ``hdr.kind`` is DATA, ``hdr.flush``
is 0 and ``hdr.stamp`` is 0. OPEN is offered from the cycle after the
command is accepted. BLOCK is offered only after the last payload word is
written, and CLOSE after BLOCK is taken. ``done`` is asserted for one cycle
in the cycle after the decoder takes CLOSE.

Handshake and timing
~~~~~~~~~~~~~~~~~~~~

A command is accepted in a cycle with ``valid`` and ``ready`` high, and its
``car``, ``cand`` and ``cfg`` are taken in that cycle. ``ready`` is low from
the next cycle until ``done`` and high again in the cycle of ``done``. The
demodulator only reads the frame store, through its own front end (4·K + 32
reads), and never writes it. A reset ends the command in flight with no
further job or ``done``. The decoder's queue then holds whatever jobs were
already taken, and the half restarts at 0.

With a decoder that takes every job at once, a command takes 4·K + 76 cycles
from acceptance to ``done``, at most 588 cycles at K = 128. The budget is
``T_DEM = 8·L_S + 512`` cycles, at least 896 because K ≤ L_S.

Fixed-point check
~~~~~~~~~~~~~~~~~

We checked the fixed-point chain of the front end and the demodulator
against the sent symbols on clean bursts stored at 12 bits. Each run took 200
bursts with δ drawn uniformly over ±8 symbols, an offset drawn over ±Rs/8,
and L, R and C drawn over their legal ranges. The candidate carried the true
timing rounded to 1/64 symbol and the true offset rounded to 2^-16 cycle a
symbol. The table gives the angle error of the soft symbols against
π·m_k/4.

==========================  ==============  ==============
burst peak in stored LSBs   largest error   rms error
==========================  ==============  ==============
1,000                       1.3°            0.52°
200                         2.1°            0.18°
30                          4.4°            0.96°
==========================  ==============  ==============

The floating-point front end gives 0.6° at most on the same kind of burst,
from the truncated pulse and the interpolation. The rest is the rounding of
the 7-bit soft symbols, whose nominal magnitude of 16 to 32 limits their
angle resolution to about 2°, and at 30 LSBs the 12-bit storage.

Decoder
-------

The decoder is the demodulator's, with ``NUM_CH`` = ``NUM_CAR``. It takes
one BLOCK job per candidate and returns R·C − 2 decoded symbols with their
fade tag and mismatch flag.

Acceptor (ACC)
--------------

The acceptor collects the decoder's output for one candidate, judges it, and
replays an accepted burst to the output unit. The sequencer gives it the
candidate's context (carrier, frame number, slot s, pass p, candidate,
snapshot) before the decoder's OPEN arrives.

Collection
~~~~~~~~~~

The decoder sends OPEN, then R·C − 2 PAY items, then CLOSE. PAY item t
carries payload bits b[2t] (item bit 0, z1) and b[2t + 1] (item bit 1, z2),
so the burst has P = 2·(R·C − 2) bits. The acceptor keeps b in a 256-bit
register (bit b in bit b) and the fade tag and mismatch flag of every item.
The register is cleared at OPEN, so its bits from P up are zero.

The CRC register r is 16 bits, set to 0xFFFF at OPEN. Every payload bit x,
in the order b[0], b[1], .. b[P − 1], updates it MSB first::

   f = r[15] ^ x
   r = ((r << 1) & 0xFFFF) ^ (f ? 0x1021 : 0)

The CRC passes when r = 0 after all P bits.

Header check
~~~~~~~~~~~~

The header is H = b[15:0] with REPLICAS = H[1:0], SLOT_LO = H[7:4] and
SLOT_HI = H[11:8]. Bits [3:2] and [15:12] are ignored. With the configured
replica count K (1 or 2), the frame's N_S and the own slot s, the header
passes when all of these hold:

* REPLICAS = K.
* s = SLOT_LO or s = SLOT_HI.
* K = 1: SLOT_LO = SLOT_HI.
* K = 2: SLOT_LO ≠ SLOT_HI, SLOT_LO < N_S and SLOT_HI < N_S.

With K = 2 the twin slot is SLOT_HI when s = SLOT_LO and SLOT_LO otherwise.
The check of both slots against N_S keeps the twin inside the frame whichever
replica was decoded.

Resolved table
~~~~~~~~~~~~~~

Each carrier has a table of up to 32 keys. The key of a burst is
{H, F}, with F the 16-bit CRC field as sent, F[15 − j] = b[P − 16 + j]. The
table of a carrier is emptied by ``frame_start`` for that carrier, which the
sequencer gives at the frame's first visit. A burst is a duplicate when its
key equals a key in its carrier's table. All entries are compared at once.

The outcome takes the first failing check in this order:

=======  ===========================================
outcome  condition
=======  ===========================================
CRC      r ≠ 0
HEADER   the header check fails
DUP      the key is in the table
OK       none of the above
=======  ===========================================

An OK burst's key is added to the table. When the table already holds 32
keys, the burst is still delivered and cancelled but its key is not entered,
so a later copy of it in the same frame would not be seen as a duplicate.
Admitted loads stay far below 32 resolved bursts a frame.

Replay
~~~~~~

An OK burst is sent to the output unit as OPEN, 32 info items, the R·C − 2
payload items, and CLOSE, in this order. Every item has ``hdr.ch`` = carrier,
``hdr.kind`` = DATA, ``hdr.flush`` = 0 and ``hdr.stamp`` = the frame number.

===============  ==============================  ===============  ==========
item             bits                            fade, mismatch   cause
===============  ==============================  ===============  ==========
OPEN             0                               0                NORMAL
info j (0-15)    W0[2j + 1 : 2j]                 0                NORMAL
info j (16-31)   W1[2j − 31 : 2j − 32]           0                NORMAL
payload t        b[2t + 1 : 2t]                  as decoded       NORMAL
CLOSE            0                               0                NORMAL
===============  ==============================  ===============  ==========

The two info words:

=====  ========  ===========================================================
word   bits      field
=====  ========  ===========================================================
W0     [15:0]    frame number
W0     [19:16]   slot s the burst was decoded in
W0     [23:20]   SLOT_LO
W0     [27:24]   SLOT_HI
W0     [31:28]   pass p (the first pass is 1)
W1     [15:0]    (pos − s·L_S·64) mod 2^16, pos as the candidate carried it
W1     [31:16]   freq as the candidate carried it
=====  ========  ===========================================================

The output unit packs PAY items 16 to a word, so W0 and W1 are the first two
words after its status word, and the payload starts in the third. The status
word counts 2·(R·C + 30) bits.

Result and events
~~~~~~~~~~~~~~~~~

The acceptor gives the sequencer one result per candidate: the outcome and,
for OK with K = 2, the twin slot. A failed burst gets its result without any
item sent, and it is neither delivered nor cancelled. An OK burst gets its
result in the cycle after the output unit takes its CLOSE. The payload bits
stay unchanged from the OK result until the next candidate's first PAY item,
which the sequencer does not start before the canceller is done. Every judged
burst gives one accept event with its carrier and outcome, in the cycle of
its result.

Timing
~~~~~~

From the cycle the decoder's CLOSE is taken, a failure's result follows 2
cycles later, and an OK result R·C + 35 cycles later when the output unit
takes an item every cycle. The budget is R·C + 128. The output unit keeps its
input ready in every cycle out of reset and drops whole bursts at a stalled
sink instead, so a stalled stream sink never delays the replay. A source that
held ready low would delay the result cycle for cycle and is outside the
budget. The acceptor is ready for the decoder in every cycle out of reset
except between the decoder's CLOSE and the result, when the step order
guarantees that the decoder has nothing for it.

Reset
~~~~~

Reset empties every resolved table and ends any collection or replay without
a result. The decoder's ``ready`` and every valid and pulse output are low
during reset.

Canceller (CAN)
---------------

The canceller takes an accepted burst, rebuilds its symbols from the decoded
payload, refines the detector's timing and offset over the whole burst,
estimates a gain track from the payload symbols, and subtracts the
regenerated burst from the frame in SIC. It does this on the own slot and then,
with two replicas, on the twin's slot. Every fixed-point step below is exact.
Values are integers, ``>>>``, ``R(v, s)`` and ``sat(v, w)`` are those of the
arithmetic conventions, and intermediate values never wrap unless the text
says so.

Notation for one command:

* ``L = L_sync``, ``N = R·C`` (payload symbols), ``K = L + N`` (burst symbols).
* ``F = 4·N_S·L_S``, the frame length in stored samples.
* ``s = cfg.seg`` (3 to 7).
* ``tau`` is a position in 1/64 symbol from the frame start (the pulse peak of
  burst symbol 0, so symbol k peaks at ``tau + 64·k``), ``f`` an offset in
  2^-16 cycle a symbol (16 bits signed).
* ``FE(p, f)`` is one request to the canceller's own front end (Front end
  section) with ``req_pos = p + 64·L``, ``req_first = 0``, ``req_count = N``
  and ``req_freq = f``, so that its symbol j is payload symbol ``k = L + j``
  of a burst at p. It gives ``m_k`` for ``k = L .. K − 1``, with two
  fractional bits over the stored samples' scale. Because ``req_pos`` is at
  least 64·L − 16, no request position is ever negative. The canceller never
  runs the front end over the sync word.

Burst symbols
~~~~~~~~~~~~~

The payload bits ``bits[0 .. 2N − 5]`` are encoded by the trellis code
(Trellis code section) into the terminated block of N coded symbols
``c_t``, t = 0 .. N − 1, with coded symbol t taking bits 2t (z1) and 2t + 1
(z2), and the two termination symbols last. Coded symbol ``t = r·C + c`` is
sent at block index ``c·R + r``. The differential symbols are

* ``m_k = 2·q_k`` for k < L, with ``q_k = cfg.sync[2k+1:2k]``,
* ``m_k = c_t`` for ``k = L + c·R + r``, ``t = r·C + c``,

and the phase indices are ``a_k = (a_(k−1) + m_k) mod 8`` with
``a_(−1) = 0``, for k = 0 .. K − 1.

Rotation by a phase index
~~~~~~~~~~~~~~~~~~~~~~~~~

``rot(x, y, a)`` turns (x, y) by a·45°, counter-clockwise, for a in 0 .. 7:

1. If a is odd: ``(x, y) = (R((x − y)·23170, 15), R((x + y)·23170, 15))`` and
   ``a = a − 1``.
2. Turn by a/2 quarters: 0 gives (x, y), 1 gives (−y, x), 2 gives (−x, −y),
   3 gives (y, −x).

Note that 23,170 is round(2^15/√2), and step 1 rounds once for each rail.

Segment sums
~~~~~~~~~~~~

A prompt pass ``FE(p, f)`` gives ``z_k = rot(m_k, (8 − a_k) mod 8)`` for every
payload symbol. With a segment length ``2^l``, segment j holds payload symbols
``k = L + j·2^l .. L + (j + 1)·2^l − 1`` (cut at K), and
``S_j = Σ z_k`` over the segment (complex, exact). The mean of a whole
segment is ``T_j = R(S_j, l)`` on each rail.

Re-estimation on the own slot
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Start with ``tau = cand.pos`` and ``f = cand.freq``. Two iterations i = 0, 1
follow. Both use segments of 8 symbols (``l = 3`` in the segment sums), so
every segment mean in this section is ``T_j = R(S_j, 3)``, and
``J = N >>> 3`` whole segments take part (at least 2, because N ≥ 18).
Symbols past the last whole segment take no part in either iteration. The
iterations differ only in the lag ``D_i`` of the phase slope, in segments:

* ``D_0 = 1``,
* ``D_1 = 2^(bitlen(J) − 2)``, the largest power of two not above J/2.

With N ≤ 112, J is at most 14 and D_1 is 1, 2 or 4 (J = 2 to 3, 4 to 7 and
8 to 14). Let ``d_i = log2 D_i``.

Each iteration runs three passes at the same ``tau`` and ``f``:

1. Prompt ``FE(tau, f)``: ``T_j`` for j < J.
2. Early ``FE(tau − 16, f)``: the same segment means, ``E_j``.
3. Late ``FE(tau + 16, f)``: ``Lt_j``.

Then, from the three sets of means:

4. Timing error ``err = Σ_j (Re T_j·Re D_j + Im T_j·Im D_j)`` with
   ``D_j = Lt_j − E_j``, and power ``pw = Σ_j (Re T_j² + Im T_j²)``, over
   j < J.
5. Timing step: if ``pw = 0`` then ``dt = 0``, otherwise
   ``q = min(16, floor((2·|err|·7404 + 256·pw) / (512·pw)))`` and
   ``dt = q`` for err ≥ 0, ``dt = −q`` for err < 0. The constant 7,404 is
   round(2^8·64/2.21284), where 2.21284 is the magnitude of the early-late
   slope of a unit symbol per symbol of timing error, so dt is the
   discriminator's estimate in 1/64 symbol, rounded, at most a quarter
   symbol.
6. Phase slope at lag ``D = D_i``:
   ``P = Σ_j T_j·conj(T_(j−D))`` over j = D .. J − 1, that is
   ``Re P = Σ (Re T_j·Re T_(j−D) + Im T_j·Im T_(j−D))`` and
   ``Im P = Σ (Im T_j·Re T_(j−D) − Re T_j·Im T_(j−D))``, exact. The means of
   the prompt pass of the same iteration are used. The sum has J − D terms,
   never more than the J terms of pw, so \|Re P\| and \|Im P\| never exceed pw.
7. Angle of P by the vectoring CORDIC of the Doppler and differential
   detector, kept at 2^-22 turn: if P = 0 then ``theta = 0``. Otherwise let
   ``mx = max(|Re P|, |Im P|)``, ``sh = max(0, bitlen(mx) − 20)``,
   ``(x, y) = (Re P >>> sh, Im P >>> sh)``. If x < 0, negate both and start
   ``Z = 2^21``, else ``Z = 0``. With ``X = 4·x`` and ``Y = 4·y``, for
   i = 0 to 15 with ``A_i = round(2^22·atan(2^-i)/(2π))``: if Y < 0 then
   ``X, Y, Z = X − (Y >>> i), Y + (X >>> i), Z − A_i``, else
   ``X, Y, Z = X + (Y >>> i), Y − (X >>> i), Z + A_i``. ``theta`` is Z taken
   modulo 2^22 as a signed 22-bit value.
8. Offset step ``df = R(theta, 9 + d_i)`` in 2^-16 cycle a symbol. theta is
   the phase advance over ``8·D_i`` symbols, and the shift takes out 2^6 for
   the change of unit from 2^-22 turn to 2^-16 cycle and 2^(3 + d_i) for the
   symbols, so the shift is 9 in iteration 0 and 9, 10 or 11 in iteration 1.
   Rounding adds ``2^(8 + d_i)`` ahead of the arithmetic shift, so ties go
   up. Because \|theta\| ≤ 2^21, \|df\| ≤ 2^12 and never saturates.
9. Update ``tau = min(max(tau + dt, 0), 16·F − 1)`` and
   ``f = sat(f + df, 16)``.

Iteration 1 runs its passes at the ``tau`` and ``f`` of step 9 of
iteration 0. After the second iteration, ``tau`` and ``f`` are the refined
estimates. They are returned in ``refined.pos`` and ``refined.freq``, and
``refined.metric`` is ``cand.metric`` unchanged. ``cfg.seg`` takes no part
in the re-estimation, only in the gain track.

Gain track
~~~~~~~~~~

A gain pass is one prompt pass ``FE(tau, f)`` at the final estimates of the
copy being cancelled. Its segments cover every payload symbol. There are
``J = max(1, N >>> s)`` of them, segments 0 to J − 2 hold ``n_j = 2^s``
symbols each, and the last one holds the rest,
``n_(J−1) = N − (J − 1)·2^s``. The last segment therefore has from 2^s to
``2^(s+1) − 1`` symbols, or all N when N < 2^s. A remainder shorter than 2^s
is never given a segment of its own, because a gain taken over a few symbols
carries the noise and any colliding burst of the slot almost unaveraged into
the end of the track. With ``RECIP(d) = floor(65536 / d)``:

* Segment gain ``G_j = R(S_j·RECIP(n_j), 12)`` on each rail, the mean with
  4 fractional bits.
* Centre of segment j in half symbols of the payload: ``h_j = 2·j·2^s + n_j − 1``.

For each burst symbol k = 0 .. K − 1, with ``u = 2·(k − L)`` (negative over
the sync word):

* If J = 1 or ``u ≤ h_0``: ``g_k = G_0`` (the first payload segment's gain
  is carried back over the sync word).
* If ``u ≥ h_(J−1)``: ``g_k = G_(J−1)``.
* Otherwise, with j the largest index for which ``h_j ≤ u``,
  ``D = h_(j+1) − h_j``, ``w = (u − h_j)·RECIP(D)`` and, on each rail,
  ``g_k = G_j + R((G_(j+1) − G_j)·w, 16)``.

The regeneration weight of symbol k is ``c_k = rot(g_k, a_k)``.

Regeneration and subtraction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The span of a copy at ``tau`` covers every stored sample within four symbols
of a burst symbol's peak, clipped to the frame:

* ``n_lo = max(0, (tau − 256 + 15) >>> 4)``,
* ``n_hi = min(F − 1, (tau + 64·(K − 1) + 256) >>> 4)``.

For each n from ``n_lo`` to ``n_hi`` in ascending order:

1. Pulse sum ``v = Σ_k c_k·PULSE[16·n − tau − 64·k + 256]`` over the k in
   0 .. K − 1 for which the index lies in 0 .. 512 (at most 9 symbols), with
   ``PULSE`` of the pulse tables (see Detector), exact on each rail.
2. ``(x0, y0) = (R(Re v, 15), R(Im v, 15))``.
3. Rotation phase ``phi = (f·(16·n − rho)) mod 2^22`` in 2^-22 turn, with
   ``rho = tau + 64·L``, the position at which the front end's de-rotation
   had zero phase in the gain pass ``FE(tau, f)``. The regenerated burst
   therefore turns with the same reference over the whole span.
4. Quadrant ``qd = ((phi + 2^19) >>> 20) mod 4`` and residual
   ``Z = phi − qd·2^20``, taken modulo 2^22 as a signed value in
   [−2^19, 2^19). Turn (x0, y0) by qd quarters counter-clockwise as in
   ``rot``, then ``X = 4·x``, ``Y = 4·y`` and run 16 steps: if Z ≥ 0 then
   ``X, Y, Z = X − (Y >>> i), Y + (X >>> i), Z − A_i``, else
   ``X, Y, Z = X + (Y >>> i), Y − (X >>> i), Z + A_i``.
5. Regenerated sample ``(wi, wq) = (R(X·19898, 23), R(Y·19898, 23))``,
   where 19,898 is round(2^15/1.64676) and takes out the CORDIC gain. The
   shift removes the factor 4 of step 4, the gains' 4 fractional bits and
   the front end's 2, which leaves the stored samples' scale.
6. The stored sample (I, Q) is read and ``(sat(I − wi, 12), sat(Q − wq, 12))``
   is written back at n. A sample where either rail clips counts one
   ``sub_sat`` event.

Every sample of the span is written, also where the regenerated value is
zero. Reads and writes never leave [0, F), and samples outside the span are
not touched.

Twin
~~~~

After the own copy is subtracted, with ``cmd.twin_valid`` high the twin is
placed at ``tau_t = min(max(tau + 64·L_S·(twin_slot − slot), 0), 16·F − 1)``
with the refined ``f``. No timing or offset is estimated on the twin's slot. A
gain pass ``FE(tau_t, f)`` runs on the samples as they are after the own
subtraction, gives the twin's own gain track as above, and the twin is
regenerated and subtracted in the same way.

Results
~~~~~~~

* ``touch_prev = (n_lo < 4·L_S·slot)`` and ``touch_next = (n_hi ≥ 4·L_S·(slot + 1))``
  for the own span, and the same with ``twin_slot`` and the twin's span for
  ``twin_touch_prev`` and ``twin_touch_next`` (both low without a twin).
* ``cancel_valid`` pulses once for each copy subtracted, after its last write.
* ``done`` pulses for one cycle after the last write of the command.
  ``refined`` and the touch flags are valid from ``done`` until the next
  command is accepted.

Handshake
~~~~~~~~~

A command is accepted in a cycle with ``valid`` and ``ready`` high.
``ready`` is low from the cycle after acceptance until ``done``, and high
again in the cycle of ``done``. It takes the
command's fields in the accepting cycle and reads ``bits`` during the first
N cycles after it, so the acceptor must hold them until ``done``. The SIC port
is used only between acceptance and ``done``.

Cycle count
~~~~~~~~~~~

The work of one command is serial. A front end request of N symbols takes
``4·N + 60`` cycles from acceptance to done (Front end section), and a copy is
regenerated at one sample a cycle:

=====================================  ======================================
step                                   cycles
=====================================  ======================================
symbols                                N + K + 3
own iterations (6 passes)              6·(4·N + 60) + about 2·40
own gain pass and gains                4·N + 60 + 2·J + 45
own regeneration                       4·(K − 1) + 33 + 36 + 30
twin gain pass and gains               4·N + 60 + 2·J + 45
twin regeneration                      4·(K − 1) + 33 + 36 + 30
=====================================  ======================================

J is the number of gain segments, at most N/8. With K ≤ L_S and
N ≤ L_S − 16 this is at most about ``43·L_S + 320``, within the budget
``T_CAN = 40·L_S + 2,048`` for every L_S up to 128. The largest command
(L_S = 128, K = 128, N = 112, with a twin) was measured at 5,787 cycles
against a budget of 7,168.

Residual
~~~~~~~~

The residual of a lone burst is its power left after subtraction, measured by
regenerating the burst from the estimates of the noisy frame and subtracting
it from the noiseless burst, against the burst's power. We ran this model,
with a script that is not kept in the tree and has no make target, with L_S = 128, G = 4, R = 8, C = 10, L_sync = 32 and noise of 20 counts
rms over 40 bursts with δ and the offset drawn
over their ranges:

==============================  ==========  =======  =======  ==========
condition                       target      mean     worst    met
==============================  ==========  =======  =======  ==========
AWGN, Es/N0 = 30 dB, s = 7      −30 dB      −37.2    −33.0    yes
fading, Es/N0 = 20 dB, s = 3    −15 dB      −12.0    −7.2     no
==============================  ==========  =======  =======  ==========

The fading figure is not a fixed-point loss. The floating-point receiver of
the plan gives −11.9 dB on 30 draws of the same conditions, and −12.5 dB with
the true timing and offset, so the miss lies in the segment gain track with
linear interpolation under these conditions.

Output
------

The output unit is the demodulator's, with ``NUM_CH`` = ``NUM_CAR`` and a
page quota per carrier. Every accepted burst leaves as one packet: the output
unit's status word, two info words and the payload words (the interface
document, Output stream). Bursts of one carrier leave in the order they were
accepted. The order across carriers is free. A burst that meets a full quota
is dropped whole and flagged on the carrier's next status word, as in the
demodulator. A dropped burst is still cancelled, so the sink never changes
which bursts SIC resolves and never holds up SIC or the input.

Control (CTRL)
--------------

Control holds a shadow set, an active set and an apply state for each
carrier. The host writes the shadow set over APB and asks for it with
COMMAND. The active set is what the frame collector and the channelizer use,
and control changes it only between frames or on a flush. The register fields
are given in the interface document (doc/ra_interface.rst). Below, Q.F is the
field F of set Q, and a set whose ENABLE is 0 is called disabled.

Apply states
~~~~~~~~~~~~

Each carrier is in one of three states.

=========  ==========================================================
state      meaning
=========  ==========================================================
IDLE       the shadow set is not asked for
PENDING    a commit or flush was accepted, the shadow set waits to
           become active
DRAINING   the set is active, and frames of the previous set may still
           be in SIC
=========  ==========================================================

In PENDING the shadow set is the pending set, because shadow writes to the
carrier are refused in that state. A commit is accepted only in IDLE. A flush
is accepted in every state.

Commit
~~~~~~

An accepted commit moves the carrier from IDLE to PENDING in the cycle PREADY
is high. The set becomes active at the carrier's next frame boundary, which is
the first cycle n, from the cycle after PREADY on, in which all of these hold:

* the state is PENDING;
* ``cfg.collecting[c]`` is low;
* ``cfg.flush[c]`` is low (it is high in the cycle after an accepted flush);
* no APPLY marker of the carrier is waiting or due (see Channelizer marker).

At the end of cycle n control copies the shadow set into ``cfg.cfg[c]``, saves
the bound of the set (see Admission) as the active bound, saves the quota in
force as the previous quota, and moves to DRAINING. ``cfg.cfg[c]`` never
changes in a cycle after one in which ``cfg.collecting[c]`` was high, so the
frame in collection finishes under the old set and the frame in SIC keeps its
snapshot. The frame collector takes a frame's snapshot in the cycle of its
first sample, so a frame whose first sample comes in cycle n + 1 or later
has the new set.

A commit that changes none of the channelizer fields (ENABLE, RATE, BANK and
the frequency word) loses no frame and sends no marker.

Channelizer marker
~~~~~~~~~~~~~~~~~~

When the new set differs from the old one in ENABLE, RATE, BANK or the
frequency word (any bit, whether or not the carrier is enabled), control also
pulses ``cfg.retune[c]`` in cycle n + 1, together with the new ``cfg.cfg[c]``,
and sends the channelizer an APPLY marker. The frame collector drops the first
frame started from cycle n + 1 on as RETUNE, because it begins inside the
filters' fill transient.

The injection sample depends on whether the commit waited for a frame:

* If a frame of the carrier was in collection in some cycle from the cycle
  after PREADY to cycle n, cycle n follows that frame's last sample, and the
  injection sample is the input sample whose stamp is e + 128, where e is the
  stamp of the frame's last stored sample.
* Otherwise, and always for a flush, the injection sample is the first sample
  accepted (``sched.sample_valid``) in cycle n or later.

The first rule is stated in input samples because cycle n follows the frame's
last item by the channelizer's delay in cycles, which depends on the sample
spacing and on the other carriers. 128 input samples cover that delay at every
spacing the block supports. The channelizer needs at most 66·NUM_CAR + 47
cycles from a sample to its item (Raichur-DEMOD specification, Control) and
the collector 3 more, which is 16 input samples at the large build's minimum
spacing of 20 cycles. 128 is also a multiple of the item spacing at every rate
(16, 32 and 64 input samples), so the restarted filters keep the output grid
of the frames before the commit. A frame that starts between cycle n + 1 and
the injection sample is the RETUNE frame.

``sched.inject_due[c]`` rises in the cycle after the injection sample is
accepted, and falls in the cycle after the marker slot
(``sched.inject_valid`` with ``inject_ch`` = c). The ``sched.pend_*`` fields of
the carrier are the active set's, so they are stable from cycle n + 1 until
the next apply. ``sched.active_en[c]`` takes the new ENABLE in the cycle after
the marker slot. ``sched.inject_flush[c]`` is 1 for a marker that a flush
sent. The channelizer passes the marker on to the frame collector, which
ignores it.

Draining
~~~~~~~~

A carrier leaves DRAINING for IDLE in the first cycle in which all of these
hold:

* at least 3 cycles have passed since cycle n;
* ``seq.busy[c]`` is low;
* no APPLY marker of the carrier is waiting or due.

The sequencer keeps ``seq.busy[c]`` high while it holds a frame of the
carrier, in SIC or waiting, from at most two cycles after ``frame.done`` until
the bank is released. While the carrier drains, the quota in force is the
larger of the active set's quota and the previous quota, because the last old
frame can still deliver bursts.

A commit is refused in DRAINING, so at most two sets have frames in the
engine. With an admitted configuration and a mark period of at least one
frame, the old frames leave SIC before the first new frame is complete, so a
carrier drains within one new frame period.

Flush
~~~~~

An accepted flush pulses ``cfg.flush[c]`` and ``seq.flush[c]`` for one cycle,
in the cycle after PREADY, and moves the carrier to PENDING. The frame
collector drops the frame in collection (CUT), and the sequencer ends the
carrier's frame in SIC after its current step (FLUSHED). The shadow set then
becomes active at the first cycle that meets the commit conditions above, which
is at once unless the collector still reports ``collecting``. A marker and a
retune follow under the same rule as for a commit, only when a channelizer
field changes. A flush in PENDING takes over the waiting commit. A flush in
DRAINING ends the wait for the old frames in the same way as for the new ones.
Bursts already handed to the output stay there.

Admission
~~~~~~~~~

A COMMAND is refused, and changes nothing but IRQ_STATUS.COMMIT_REFUSED, when
the carrier number is not below NUM_CAR, when both or neither of COMMIT and
FLUSH are set, or when it is a COMMIT and the carrier is not IDLE in the first
cycle of the access phase. Such a COMMAND completes in the second cycle of its
access phase, and so does a write to COMMAND with ``pstrb`` other than
4'b1111, which is refused as a transfer and changes nothing, COMMIT_REFUSED
included. Otherwise the shadow set S is checked, and the COMMAND completes in
the seventh cycle of its access phase. A disabled S is always admitted, with
bound 0 and quota 0. An enabled S is refused when any
of these holds:

* S.RATE is 3, or S.BANK is not below RA_BANKS (4 large, 2 small);
* N_S is outside 2 to 16, L_S outside 48 to 128, or N_S·L_S > 2,048;
* G > 8, L_sync is outside 16 to 32, R or C is outside 1 to 16, or R·C < 18;
* L_sync + R·C + 2·G > L_S;
* REPLICAS is neither 1 nor 2, I_MAX is outside 1 to 8, or SEG is outside
  3 to 7;
* QUOTA < min_pages(S);
* bound(S) > period(S);
* the command is a COMMIT, the active set is enabled, and the active bound
  > period(S);
* the pool sum exceeds the pool.

The last two rules look at the active set of the same carrier only, and the
pool sum is the only place where other carriers take part. The arithmetic is
exact in unsigned integers::

   min_pages(S)   = ceil((3 + ceil((R·C − 2) / 16)) / 16)
   step(L_S, R·C) = 104·L_S + 8·R·C + 7,168
   S_MAX          = step(128, 112) = 21,376
   bound(S)       = I_MAX · N_S · (step(L_S, R·C) + (NUM_CAR − 1) · S_MAX)
   period(S)      = N_S · L_S · (256 >> RATE) · 100

step is step_cycles of rdm_ra_pkg written out, the worst case of one slot
visit with two candidates. bound is in cycles and period is the frame time at
100 cycles an input sample (256, 128 and 64 input samples a symbol at 2,400,
4,800 and 9,600 sym/s). min_pages is 1 for every admissible R·C. The active
bound is the bound(S) saved at the last apply, and 0 after reset. A FLUSH does
not apply the rule on the active bound, because it ends the old frames.

The pool sum adds one charge per carrier, and must not exceed POOL_WORDS / 16
pages (128 large, 32 small)::

   quota(Q)  = Q.QUOTA if Q is enabled, else 0
   in_force  = max(quota(active), previous quota)  in DRAINING
             = quota(active)                       otherwise
   charge(c) = max(in_force, quota(S), held)       for the commanded carrier
             = max(in_force, quota(shadow), held)  for another carrier in PENDING
             = max(in_force, held)                 for another carrier otherwise

held is the carrier's page count in the output unit (``out_ctl.held``).
PAGES_USED reads the same sum with every carrier charged as "another
carrier", taken one cycle before the read. The admission sum uses the states,
quotas and held counts of the third cycle of the access phase.

Examples at NUM_CAR = 4: N_S = 16, L_S = 128, R·C = 112, I_MAX = 8 gives
bound = 8·16·(21,376 + 64,128) = 10,944,512 cycles, which fits every rate
(period 13,107,200 at 9,600 sym/s). N_S = 2, L_S = 64, R·C = 18 and I_MAX = 1
at 9,600 sym/s has period 819,200 and bound 2·(13,968 + 64,128) = 156,192, so
a commit to it from the first set is refused by the rule on the active bound.

Counters
~~~~~~~~

Every counter is 32 bits and wraps. A read returns the count before an
increment in the first cycle of the access phase. A write of any value to a
counter clears it in that cycle, and an increment in the same cycle leaves the
count at the increment. Counts survive applies and flushes.

==============  ============================================================
counter         increment
==============  ============================================================
SAMPLE_COUNT    1 for every ``sched.sample_valid``
OVERRUN_COUNT   1 for every ``sched.overrun``
FRAMES          1 when a frame of the carrier leaves SIC (``seq.frame_valid``),
                whatever its status
FRAMES_DROPPED  1 for every drop event of the collector (CUT, DROPPED, SHORT,
                RETUNE)
CANDIDATES      1 for every burst the acceptor judges (``evt.accept_valid``)
BURSTS          1 when the sink takes the last word of a packet
                (``out_ctl.deliver_valid``)
ERRORS          1 for an accept event with outcome CRC or HEADER
DUPLICATES      1 for an accept event with outcome DUP
CANCELLATIONS   1 for every replica subtracted (``evt.cancel_valid``)
SINK_DROPS      1 for every packet the output unit drops (``out_ctl.drop_valid``)
SATURATIONS     1 for a storage saturation plus 1 for a subtraction saturation
                of the carrier in the same cycle (0, 1 or 2)
==============  ============================================================

LAST_FRAME and LAST_COUNTS hold the last frame of the carrier that left SIC or
was dropped: number, status and passes, and the frame's candidates, decodes,
errors and duplicates as the sequencer reported them. A dropped frame has zero
passes and counts. When both events come for one carrier in one cycle, the drop
is kept, because the dropped frame is the newer one. Both registers are 0
after reset.

Interrupt
~~~~~~~~~

IRQ_STATUS bits are sticky. A cause sets its bit in the cycle after its
event. A write of 1 clears a bit, and a set in the same cycle wins. ``irq`` is
registered from the next values of both registers, so it is high exactly while
(IRQ_STATUS & IRQ_ENABLE) is nonzero.

===================  =======================================================
cause                event
===================  =======================================================
FRAME_DONE           a frame left SIC, any carrier and status
COMMIT_REFUSED       a COMMAND was refused (see Admission)
BURST_DROPPED        the output unit dropped a packet
FRAME_DROPPED        the collector dropped a frame
INPUT_OVERRUN        a sample was lost to input overrun
INTERNAL_OVERFLOW    a unit raised its overflow flag, a marker slot came for a
                     carrier without a marker due, or a marker retirement
                     reached control
SATURATION           a storage or subtraction saturation
===================  =======================================================

Frame marks
~~~~~~~~~~~

The frame mark (s_axis TUSER bit 0) is registered with the sample, as the
channelizer registers the sample. When the sample is accepted, control gives
``mark.valid`` in the same cycle with ``mark.stamp`` equal to the sample's
stamp (SAMPLE_COUNT before the increment). ``mark.count`` is always the stamp
of the next sample to be accepted.

Reset
~~~~~

After reset every carrier is IDLE and disabled (active and shadow sets all
zero), no marker is due, the active bounds and previous quotas are zero, and
every counter, IRQ_STATUS and IRQ_ENABLE are zero. An APB access not completed
when reset is sampled low never completes, and an access in the first cycle
after reset is taken normally.
