Channelizer (CHAN)
==================

The channelizer is three pipelines joined by one queue. The sweep sequencer
turns each accepted input sample into one slot per channel in the sweep. The
slot pipeline runs the NCO, the CORDIC mixer and the CIC integrators in every
slot, and the CIC combs in the slots that complete a decimation period. Its
results wait in the FIR queue, and the FIR takes them one at a time and sends
4-sps samples and APPLY markers to PWR.

Sweep
-----

The input port is registered, so a sample is accepted (``sample_valid``) or
dropped (``overrun``) in the cycle after ``s_axis_tvalid``. The sample is
dropped while the sequencer is busy, which is from the acceptance of the
previous sample until its last slot has issued.

In the cycle after acceptance the sequencer latches ``active_en |
inject_due`` as the sweep list, together with ``active_en`` and the flush
bits. Each cycle it issues the lowest channel left in the list. The slot
register drives ``inject_valid`` for a channel with an injection due, and the
slot pipeline reads the channel's ``pend_*`` fields in that same cycle.

Two slots of one channel must be at least ``REUSE_GAP`` = 5 issue cycles apart,
because the integrators are written back 4 cycles after they are read. Within a
sweep the channels differ. Across sweeps the first slot of a sweep waits until
5 cycles have passed since the last slot of the sweep before. At any spacing
of at least S_min the gap is at least 17 cycles, so the wait only happens in
the overrun range.

Slot pipeline
-------------

=========  ==========================================================
stage      work
=========  ==========================================================
P1         slot register, NCO context read, ``inject_valid``
P2         NCO update and ``pend_*`` fields, quadrant mapping
P3..P19    CORDIC, one rotation step a stage
C0         mixer output rounded, integrator read
C2         integrator data, stages 1 and 2
C3         stages 3 and 4
C4         integrator write-back, comb data, combs 1 and 2
C5         combs 3 and 4
C6         comb write-back, rounding R(c4, 14)
C7         FIR queue push
=========  ==========================================================

The comb context is read at C2, only in slots that complete a period. In a
marker slot the sample is first processed under the old set, and the
integrators, the comb delays and the decimation phase are then written as zero.
The phase is kept (advanced by the old frequency word) only when an enabled
channel stays enabled, and it starts at zero otherwise.

The marker rides in the same queue entry as the CIC output of its slot, if
there is one, so the queue takes at most one entry a cycle. The entry holds
the new rate and bank, which the FIR loads when it takes the marker.

FIR
---

The FIR takes one queue entry a cycle. It reads the channel's FIR context in
the take cycle and, in the next cycle, writes the CIC output into the delay
line at ring index ``wp`` and updates the context. A context read that meets
the previous entry's write is served from a forwarding register, so
back-to-back entries of one channel are correct.

The delay line holds 256 entries per channel in four banks, with ring index r
in bank r mod 4 at row r div 4. An entry whose CIC output completes a
decimation period starts a job of 8·D beats (64, 32 or 16). Beat p reads the
coefficient word {bank, p} and taps 4p to 4p + 3, which sit at the four
consecutive ring indices wp − 4p − 3 to wp − 4p, one in each bank. Bank b is
read at row (wp div 4) − p, less one when b > wp mod 4, and its tap goes to
lane (wp − b) mod 4. Taps past the channel's fill are replaced by zero, so a
restarted channel sees an empty line without clearing it. The job length
comes from the rate in the channel's context, so a rate change takes effect
with the marker, and a channel at 4,800 or 9,600 sym/s reads only the first
128 or 64 taps of its bank.

=======  ==============================================================
stage    work
=======  ==============================================================
issue    delay-line and coefficient reads
1..2     RAM read, RAM output register
3        lane select, fill mask, operand registers
4        partial products, coefficient by each byte of the sample
5        two products per rail and lane pair
6        sum of the four lanes per rail, 36 bits
7        lower 21 bits of the accumulator, carry registered
8        upper 21 bits of the accumulator, one beat behind
item     rounding R(acc, 17), saturation to 16 bits
=======  ==============================================================

The accumulator has 42 bits, so a sum of 256 full-scale products cannot wrap.
A marker adds one beat after the job, so the APPLY item leaves after the last
DATA item of the old set.

The next entry is taken in the cycle of the job's last beat, so a job costs
8·D + 1 cycles and an entry without an output costs one. That is 9·D cycles for
every 8·D input samples of a channel, 54 cycles per sample for 48 channels.
Delay-line writes and reads never fall in the same cycle.

Coefficient port
----------------

A coefficient word holds taps 4p to 4p + 3 of one bank, tap 4p + l in bits
[18·l + 17 : 18·l], and the host writes one tap with the bit mask. Host
accesses use cycles in which the FIR issues no beat. The FIR has priority,
and a job leaves at least one free cycle every 65, so a host access waits at
most 65 cycles. The host holds ``req`` until ``ack``. A write is acknowledged
in the cycle after it is done and a read three cycles after it is issued,
with ``rdata``. A request seen in the cycle after an ack is ignored, because
it belongs to the access just finished.

Context stores
--------------

========================  ===============================  =========================
store                     size (48 channels)               access
========================  ===============================  =========================
NCO                       48 × 67 bits (phase, frequency,   read P1, write P3
                          decimation phase), flops
CIC integrators           48 × 240 bits, SRAM               read C0, write C4
CIC comb delays           48 × 240 bits, SRAM               read C2, write C6
FIR context               48 × 14 bits (wp, full, rate,     read at take, write
                          bank), flops                      one cycle later
delay line, four banks    4 × 3,072 × 32 bits, SRAM         one write per entry,
                                                            four reads per beat
coefficients              512 × 72 bits, SRAM               one access a cycle
FIR queue                 512 × 62 bits, SRAM               one push, one read
output queue              4 × 56 bits, flops                one push, one read
========================  ===============================  =========================

The small build has 4 × 512 × 32 bits of delay line and a FIR queue of
32 × 62 bits in flops.

Queues
------

The FIR queue depth is the next power of two above
``NUM_CH·(1 + ceil(65·NUM_CH / (8·(NUM_CH + 16))))``, derived in the
specification for every channel at 2,400 sym/s restarted on one sample. Each
queue also holds three prefetched entries.

=========  =====  ===============  ======  ======================================
build      N      bound (entries)  depth   measured peak (``make TESTS=chan test``)
=========  =====  ===============  ======  ======================================
large      48     384              512     288 (48 channels at 2,400 sym/s,
                                           S = 64)
small      8      32               32      9 (8 channels at 2,400 sym/s,
                                           S = 50)
=========  =====  ===============  ======  ======================================

The bound assumes that PWR takes each item within a few cycles. A stall of PWR
holds the FIR, and the 128 spare entries of the large build cover about 1,360
stalled cycles at the worst-case arrival rate.

The output queue needs no derivation, because the FIR starts an entry only
when the output queue has room for the two items it can produce.

Overflow of either queue pulses ``overflow``, and the bound checker asserts
that it never happens.

Latency
-------

The latency from the acceptance of a sample to the CHAN to PWR item stamped
with it is:

* up to NUM_CH + 3 cycles to the sample's slot;
* 26 cycles through the slot pipeline and 4 through the queue;
* the jobs ahead of it in the queue, at most 65·(NUM_CH − 1) cycles when every
  channel's output lands in one sweep;
* 66 cycles for its own job, 9 through the MAC pipeline and 4 through the
  output queue.

That is at most 66·NUM_CH + 47 cycles, 3,215 cycles for 48 channels
(50 samples at S_min = 64) and 575 cycles for 8 channels. In the aligned case
at 2,400 sym/s the testbench measured up to 3,166 cycles for 48 channels
(``make TESTS=chan test``) and 566 cycles for 8 (``make TESTS=chan_small
test``), and it fails a case above the bound. The detector is slower than one output every 65
cycles, so it still sets the pace of the chain that D_APPLY covers.

Settled here
------------

These points are not fixed by the specification and were settled in this unit.

* The input port is registered, and acceptance is one cycle after
  ``s_axis_tvalid``.
* The first slot of a sweep waits for ``REUSE_GAP`` after the previous sweep.
* A marker shares the queue entry of its slot's CIC output.
* Coefficient words hold taps 4p to 4p + 3, tap 4p + l in bits [18·l + 17 : 18·l].
* The coefficient handshake and the ignored request after an ack, as above.

Verification
------------

The testbench (dv/tb/chan) plays control on the scheduling interface and
drives the coefficient port and a sink with random ready. It compares every
mixer output, every CIC output and every item on the output link with a
behavioural model written from the specification, and in vector mode also
with the bit-exact model's files. It runs at the large build's size, and
dv/tb/chan_small runs its aligned case at the small build's size.

=============================  ==================================================
case                           covers
=============================  ==================================================
rates                          all three rates, a bank of large taps that saturates
full-scale accumulator         every tap at +131,071 and a full-scale input with
                               the NCO held at 1/8 turn, so the sum passes 2^39
rate change                    a live channel goes from 256 taps to 64, 128 and 256
                               on one bank, the first change behind a 256-tap job
bank reuse after release       all 256 taps of a bank rewritten once the marker
                               that left it is out, then a new channel on it
live apply                     frequency change on a live channel, flush with a
                               change of rate, disable and re-enable, a marker for
                               a disabled channel, two markers in one sweep
coefficients under traffic     host writes and reads of free banks during FIR
                               traffic, writes that wait for the FIR, a later
                               apply to the rewritten bank
overrun                        spacing of 4 cycles, overruns and the reuse gap
reset in traffic               reset mid-run, a sample and a coefficient read in
                               the first cycle after it
aligned                        48 channels restarted on one sample at 2,400
                               (S = 64) and 4,800 sym/s (S = 100), with the
                               latency bound of 66·NUM_CH + 47 cycles checked
random                         random enables, applies, flushes and disables
vectors                        the bit-exact model's rate, mixed, aligned,
                               frequency change, enable and full-tap cases
=============================  ==================================================
