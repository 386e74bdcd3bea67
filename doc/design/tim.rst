Timing recovery (TIM)
=====================

Timing recovery is one in-order pipeline of eight stages shared by every
channel. Each 4-sps sample reads its channel's context, updates the timing
wave and the sample history, and, when it completes a symbol, runs four Farrow
interpolators and the phase detector and loop. Every stage moves on one
enable (``advance``), so a stall holds the whole pipeline. A two-entry output
queue sits behind it and drains on its own, so that the detector's ready never
reaches the pipeline enable.

Pipeline
--------

=====  ==================================================================
stage  work
=====  ==================================================================
S0     accept, interlock, read of both context RAMs
S1     item register, I² and Q² (one multiplier pair)
S2     registered context, history write back, emission test, framer
       feedback test, Farrow coefficients and powers of mu
S3     (I² + Q²) >> 2 registered, steps of W and P, Farrow products
S4     W and P updated, Farrow partial sums
S5     E and vote gate reduced to carry-save pairs, Farrow total and
       rounding
S6     low halves of E and the gate, output queue push
S7     high halves, vote
S8     loop update and loop context write back
=====  ==================================================================

The position is kept relative to the current sample. The context holds
``tau`` (pos mod 32) and ``skip``, the number of samples still to pass before
the next symbol. A restart sets ``tau`` = 0 and ``skip`` = 7, which is pos = 32.
A sample with ``skip`` = 0 emits a symbol, after which
``skip`` = floor((mu + 32 + delta) / 8) − 1 and ``tau`` = ``tau`` + delta mod
32. Every other sample decrements ``skip``.

Every stage holds at most one carry chain of about 33 bits, because the
synthesis builds wide adders as ripple chains. The averages of W and P take
two stages. S3 registers the step (input − average) >> TW_K, zero for an
absent sample, and S4 adds it to the average. The subtraction in S3 selects
its upper half by the lower carry, because the rotation and the restart
come before it.

On a rise of ``present`` in acquisition, S3 takes zero as the average before
the subtraction, which clears W and P. A fall of the burst state leaves
them as they are, and only the detector clears its Doppler average then.

The phase detector never forms the products. Its rows are shifted copies of
Im(W) and Re(W), one for each signed digit of COS and SIN, together with one
row that holds the +1 of every negated copy. S5 reduces the 13 rows to two
with carry-save adders. The vote gate is reduced in the same stage to a pair
whose sum is \|Re W\| + \|Im W\| − (P >> VOTE_SHIFT) − 1. S6 adds the low halves
(24 bits of E, 17 of the gate) and registers the carry, and S7 adds the high
halves. E is negative when its high half is, and zero when both halves are.
The gate is closed when the gate sum is −2 or less.

The two ISI-free points come from the five previous samples in the history and
the current one. With x(n) the current sample, x− uses x(n−5) to x(n−2) and x+
uses x(n−3) to x(n). The four interpolators (I and Q of each point) share the
fraction mu = ``tau`` mod 8.

Each interpolator evaluates the specification's Horner form expanded in
powers of mu, 3072·b + 64·mu·C1 + 8·mu²·C2 + mu³·C3, so that every product
is registered before it is added. Every term is exact in integers, so the
total is the Horner total bit for bit. S2 registers C1 to C3 together with
mu² and mu³, which come from an eight-entry table. S3 registers the three
products, of 3, 6 and 9 bits of mu, and 3072·b with the rounding constant.
S4 adds them in two pairs, and S5 adds the pairs and shifts, so the points
are ready in S6 where the symbol is pushed.

COS and SIN come from one quarter-wave table of nine hand-written entries,
round(4096·cos(2πr/32)) for r = 0 to 8, with SIN[t] = COS[t − 8]. The
entries are written in canonical signed digits, at most six for an entry
(3406 = 4096 − 1024 + 256 + 64 + 16 − 2).

Context stores
--------------

Both stores are one-port RAMs behind ``rdm_ram_1p``. The large build maps each
onto three 64×64 macros, and the small build onto flops.

=========  =============  ========================================================
store      size (bits)    contents
=========  =============  ========================================================
history    NUM_CH × 163   samples x(n−1) to x(n−5), n mod 4, previous ``present``
loop       NUM_CH × 169   W (2 × 32), P (32), tau, skip, mode of the last symbol,
                          vote counter (11, signed), N (10), fade counter (6),
                          ``present`` of the last symbol, symbol count (8), j >= F
                          flag, ACQ_STEP, N_TRACK, N_MAX, FADE_STEP
=========  =============  ========================================================

The history is written back from S2 and the loop context from S8. A read
therefore waits for any cycle in which S2 or S8 holds an item. Neither 2
nor 8 is a multiple of 3, so the unit sustains one item every 3 cycles. The
loop update feeds the RAM without a register to keep the write in S8. A
channel has at most one item in flight: an item is not accepted while an
item of its channel is in S1 to S8. Its context read therefore sees the
previous write back without forwarding, and back-to-back samples of one
channel take 9 cycles each.

Reset clears the stage valid bits, the marker load state, the epoch bits and
the output queue. The context RAMs are not reset. A channel's context is
written whole by its APPLY marker.

Framer feedback
---------------

TIM keeps one epoch bit per channel in flops, reset to 0 and toggled when the
channel's marker passes S2. The framer's epoch, consumed count and history of
the S2 channel are registered each cycle together with the channel number they
belong to. A symbol j >= F in S2 waits (``fb_wait``) until the registered
values are for its channel, the epochs are equal and
j − consumed (mod 256) < F. Its mode is then bit F − 1 − (j − consumed) of the
history. Values one cycle old are safe, because within an epoch the consumed
count only grows and the history bits of consumed symbols never change.

The stall cannot deadlock. The item that emitted symbol j − F has left S8
before the waiting item was accepted, so that symbol is already in the output
queue or downstream. The queue drains whatever the pipeline does, and the
detector and framer do not depend on TIM's input side. If the framer has not
yet taken this channel's APPLY marker, the marker is ahead of symbol j − F and
arrives first. The stall lasts at most the time symbol j − F needs to leave the
queue (two detector handshakes) and be consumed by the framer, so it is bounded
by the detector's and framer's own latency.

In an admitted configuration the stall does not occur. Symbols j − F and j are
at least 12 4-sps samples apart, which is at least 192 input samples, while
the whole path from the channelizer to the framer's report stays below 32
input samples (see the specification, Control). The feedback stall is
therefore only seen when a testbench bunches one channel's samples.

APPLY markers
-------------

A marker waits at the input while the shadow read runs. The request for
SH_TIMING of its channel is raised in the cycle after the marker appears, held
until ``gnt``, and the data is taken on ``rvalid``. The marker then enters the
pipeline and behaves as follows.

* S2 writes a zero history and toggles the channel's epoch bit.
* S6 pushes the marker to the output queue. Its header is forwarded unchanged,
  and every data field, ``present``, ``level`` and ``track`` are zero.
* S8 writes the cleared loop context: W = P = 0, tau = 0, skip = 7,
  acquisition, counters zero, N = N_TRACK, symbol count 0 and the four timing
  fields.

The loaded fields stay in one register until the marker leaves S8, so a second
marker does not start its shadow read while a marker is in S1 to S8. Markers
are rare, and this costs at most 8 cycles. With a free shadow port a marker
holds the input for about 5 cycles.

Queues and latency
------------------

The only queue is the output queue of 2 entries. S6 pushes only when the queue
is not full, so it cannot overflow. ``overflow`` is raised for a push into a
full queue, and the checker asserts that it never happens.

An item reaches the output queue 7 cycles after it is accepted. Samples
arrive at most one every 34 cycles, the FIR's output rate, while TIM
takes one every 3 cycles (9 for one channel), so no backlog forms at S_min.
TIM's share of the latency that D_APPLY must cover is therefore at most 16
cycles (the item ahead plus its own 7 stages), plus the output queue wait
when the detector is slow.

Settled here
------------

These points are not fixed by the specification and were settled in this
unit.

* The mode that decides whether a rise of ``present`` clears W and P is the
  mode of the channel's last symbol, acquisition after a restart.
* A marker leaves with its header unchanged and all other fields zero.
* Bits [7:3] of SH_TIMING are ignored.
* The framer's epoch bits reset to 0, and its consumed count and history
  change in the same cycle, counting every DATA symbol, parked or not.
* Only one APPLY of a channel is in flight at a time, as the apply handshake
  ensures, so one epoch bit is enough.

Verification
------------

The testbench (dv/tb/tim) runs the large and small builds side by side against
a reference written from the specification with the absolute symbol position
in 64-bit arithmetic. It drives RRC-shaped 8-PSK bursts with fades, full-scale
random samples and extreme values on one, several and all channels, with
back-to-back runs of one channel, random output backpressure, a framer model
of random latency, random shadow read delays, and restarts, some as soon as
the framer retires the previous marker. Every output item is compared bit for
bit and in order, and the F rule is checked at every output. A reset is
asserted with items in the pipeline and the output queue, and a marker is
presented in the first cycle after it. A separate instance of the phase
detector is checked on the zero line of every table entry and at the vote gate
threshold. The large build also runs the items of dv/tests/cases/tim_model,
written by dv/tb/tim/gen.py from the bit-exact model (two channels, two
configurations each, 1,468 symbols), and compares its symbols with the
model's. One configuration of each channel is drawn so that N is clipped by
N_MAX and passes odd sizes as it halves, and one has N_TRACK above 127 and
N_MAX = 1023. The run ends with a check that tracking steps, N doubling up to
N_MAX and halving, gated votes, wave restarts and feedback stalls were all
reached.

Synthesis of the large build alone at the slow corner (``make
pnr-synth-tim``) gives 28,777 cells with six 64×64 macros. The worst
register-to-register slack at 16.28 ns is 2.6 ns, in the mu³·C3 products of
the Farrow interpolators, where the ten worst register paths all end. The
input handshake reaches ``in.ready`` with 1.2 ns to spare, because the input
and output delays of the constraints leave that path 2.9 ns.

===============================  ==================================
measure                          seed 1, each build
===============================  ==================================
symbols compared                 about 8,300
markers compared                 about 470, half of them flushes
feedback stall cycles            about 106,000
symbols released at the F limit  about 935
===============================  ==================================
