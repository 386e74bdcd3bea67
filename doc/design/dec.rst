TCM Viterbi decoder
===================

The decoder is one trellis engine shared by all channels. A block reader
fetches the soft symbols of a BLOCK job from the framer's deinterleaver in row
order, an eight-stage pipeline turns each symbol into branch metrics and runs one
add-compare-select step a cycle, and the survivors go into a ping-pong store.
A traceback engine then walks the stored block backwards from state 0 and
sends the decoded symbols forward in order. The traceback of one block runs
while the next block's steps are written into the other bank.

No decoder state survives a block, so there are no per-channel contexts. The
channel, stamp and shape travel with the job.

Pipeline
--------

=====  ============================================================
stage  work
=====  ============================================================
0      job taken, deinterleaver address {ch, half, row, col} issued
1, 2   deinterleaver read in flight
3      soft word registered (I, Q, fade tag)
4      products 256·I, 181·(I + Q), 256·Q, 181·(Q − I) registered
5      eight rounded branch metrics R(M, 6) registered
6      ACS over 16 states, first two levels of the hard decision
7      last level of the hard decision, survivor word registered
8      survivor word written at {bank, t}
=====  ============================================================

The ACS loop is the only feedback path. Each of the 16 next states adds four
20-bit path metrics to their branch metrics, makes all six pairwise
comparisons at once and selects the largest. The select takes the smallest u
among equal candidates. A two-level comparison tree missed the clock at the
slow corner in synthesis, and so did the hard decision in the ACS stage,
which is why its last level moved a stage later. The start metrics (0 for state 0, −2^18 elsewhere) are
loaded into the registers while the first step of a block is one stage before
the ACS. The step in the ACS at that moment is the last one of the block
before, whose metrics are not needed, so blocks follow each other without a
gap and the load stays out of the loop. An erased symbol forces the branch metrics
to zero at the adder inputs, while the hard decision still uses the
unerased metrics.

Path metrics need no normalization. A branch metric is at most 356 in
magnitude, so 256 steps move a metric by less than 2^17 and the start value
of −2^18 stays inside 20 bits.

Traceback and order reversal
----------------------------

Traceback produces the decoded symbols from the last step to the first, and
the output needs them first to last. We reverse them with a small buffer and
a second pass instead of storing a whole block:

* The first pass reads steps R·C − 1 down to 16 from state 0 and records the
  state at every 16-step boundary (the start state of each segment of 16
  steps).
* The second pass reads the segments again in forward order, each from its
  recorded start state, and writes the 16 results of a segment into one half
  of a 2 × 16 reversal buffer by their step index.
* A full half is sent in ascending step order while the next segment fills
  the other half.

Segment 0 continues directly from the state left by the first pass. The last
segment that carries payload stops at step R·C − 3, so the two termination
symbols produce nothing. A 16-step block skips the first pass. The survivor
store sees one read a cycle, and the bank is released when the last read of
the second pass has been issued.

A block of L steps keeps the traceback busy for about 2.1·L cycles
(534 cycles for L = 256, measured). The block reader needs L + 1 cycles.

Storage
-------

================  ==================  ===============================================
store             size                contents
================  ==================  ===============================================
survivors         2 × 256 × 36 bits   per step: fade tag, hard decision, 16 × 2-bit u
segment states    16 × 4 bits         start state of each segment, first pass
reversal buffer   2 × 16 × 4 bits     u, fade tag and mismatch flag of one segment
job queue         JOB_DEPTH × 39      jobs as received
trace queue       8 × 31 bits         jobs in start order, with their survivor bank
path metrics      16 × 20 bits        flops
================  ==================  ===============================================

The survivor word is 36 bits rather than 35 because the fade tag of each step
must reach the PAY item, and traceback has no deinterleaver port. The wrapper
places it on three 512 × 16 two-port macros, which is the same area as 35
bits would take. Every array goes through the RAM wrappers.

Job order and markers
---------------------

The block reader takes jobs from the job queue in order. A BLOCK waits until
its survivor bank has been released by the traceback. OPEN, CLOSE and APPLY
take one cycle. Every job enters the trace queue as it starts, so the
traceback engine meets markers exactly between the blocks around them. It
sends a marker only when the previous block's last PAY item has left.

The decoder keeps no configuration, so an APPLY marker is passed on unchanged.
A flush that follows a BLOCK waits behind its traceback and leaves after the
block's payload.

Output
------

* A PAY item carries the stamp and channel of its BLOCK job.
* OPEN and CLOSE carry their own header and the CLOSE cause.
* An APPLY marker leaves with its header (kind, flush, stamp) and with item,
  cause, bits, fade and mismatch at zero. The item field is not meaningful on
  a marker.

The output has a register and one spare register. A segment read or a marker
starts only when both registers can take its item, so ready is honoured at
one item a cycle. The real output unit is always ready, and the checker
asserts that (the testbench turns the check off with ``+DEC_SINK_STALL``
when it stalls the sink on purpose).

Queues
------

=============  =======================  =========================================
queue          depth                    reason
=============  =======================  =========================================
job queue      256 (large), 32 (small)  worst case below, plus 4 head entries
trace queue    8                        backpressure only, the block reader waits
reversal       2 segments               the engine waits for a free half
=============  =======================  =========================================

The worst case for the job queue is every channel completing a block in the
same symbol period. We bound it as follows:

* A block costs at most 600 cycles (534 measured for 256 steps). The NUM_CH
  blocks of the burst drain in D ≤ 600·NUM_CH cycles (28,800 in the large
  build).
* A channel of u rate units lasts 256·S/u cycles a symbol at sample spacing
  S. The framer sends at most one job per symbol, except that CLOSE and APPLY
  come together on a flush.
* During the drain the channels add at most D·U/(256·S) + NUM_CH jobs, with U
  the units in use. Because S_min ≥ 100·U/RATE_BUDGET and
  RATE_BUDGET = 2·NUM_CH, this is at most 0.047·NUM_CH² + NUM_CH.

==============  ======  ========  ===========  =====
build           burst   drain     flush pairs  depth
==============  ======  ========  ===========  =====
large (48)      48      108       48           256
small (8)       8       4         8            32
==============  ======  ========  ===========  =====

The depth is computed from NUM_CH in rdm_dec. A pushed job is registered
before its RAM write, which keeps the input handshake off the write decoders. The ``overflow`` output pulses
when a job is offered while the queue is full, and ``in.ready`` is low then.
The checker asserts that neither happens.

Latency
-------

A BLOCK finishes reading its half within one block time of the smallest
block, so a ping-pong half is always free before the framer refills it. The
drain D is under 10 symbol periods at 9,600 sym/s for any channel count,
because S_min ≥ N + 16 gives a symbol at least 64·(N + 16) cycles. No
channel can therefore complete a second block during it, and a block waits
behind at most one block per channel:

===========  ===============  =======================================
build        worst latency    smallest block time (16 symbols, S_min)
===========  ===============  =======================================
large (48)   about 29,000     65,536 cycles (S_min = 64)
small (8)    about 5,100      24,576 cycles (S_min = 24)
===========  ===============  =======================================

In the testbench the burst of 48 blocks of 256 steps drained in 25,666
cycles and the longest job latency was 25,613 cycles.

The decoder comes after the framer's park report, so its share of the
latency that D_APPLY must cover is zero.

Timing
------

Synthesis of the small build at the slow corner (1.08 V, 125 °C) with the
61.44 MHz clock meets timing with 0.02 ns to spare by the layout estimate.
The ACS loop is the critical path (branch metric register, 20-bit add,
comparison, select, path metric register). If layout takes that margin, the
loop can be split over two cycles a step. The block reader would then need
2·L cycles, which the 2.1·L cycles of the traceback already hide.

Reset
-----

Control state (queue pointers, bank flags, sequencers, output valid) is
reset. ``in.ready`` is gated by ``rst_n``, so no job is taken while the unit
is in reset, and a job offered in the first cycle after reset is taken.
Jobs in flight at reset are lost. Nothing depends on RAM contents or
datapath registers after reset.

Points settled here
-------------------

* The survivor word holds the fade tag (36 bits).
* A PAY item takes the stamp of its BLOCK job.
* An APPLY marker leaves with item and payload fields zero.
* The deinterleaver word is read as the fade tag in [15], I in [14:8] and Q
  in [7:1], valid exactly two cycles after the address.
* ``overflow`` means a job offered while the job queue is full.

Verification
------------

The testbench (dv/tb/dec) plays the framer and the deinterleaver. It checks
every deinterleaver address against the expected row order, and every output
item against a reference decoder written in the testbench from the
specification. With ``+VECTORS=DIR`` it runs the jobs of the bit-exact model
and checks the output against the model's items. It also checks that the
model and the reference agree.

============================================  ===================================
run                                           result
============================================  ===================================
generated jobs, seeds 1 to 8, sink ready      pass (1,295 jobs, 65,720 PAY items
                                              with seed 1)
generated jobs, seeds 1 to 8, sink stalls     pass
NUM_CH = 8, seeds 1 and 2, both sinks         pass
model vectors, seeds 1 to 3, five sets        pass, model and reference agree
four-state simulator, seeds 1 and 2           pass, seed 2 from a random start
power-up metrics near the limits, both        pass (``powerup_metric``)
simulators
burst of 48 × 256 steps, ready sink           25,666 cycles (budget 28,800)
============================================  ===================================

Generated runs cover every shape limit (R·C = 16 and 256, R = 1, C = 1, all
R with C = 16 and all C with R = 16), clean blocks that must decode exactly,
noisy blocks, partial and full erasures, all-zero blocks whose metrics tie
everywhere, saturated symbols, random OPEN, BLOCK, CLOSE and APPLY sequences
across all channels, back-to-back jobs, and resets in mid-traffic followed by
a job in the first cycle after reset.
