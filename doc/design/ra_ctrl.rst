Random-access control unit
==========================

The control unit of the random-access demodulator keeps every carrier's shadow
set, active set and apply state in reset flops. With at most four carriers
the whole unit is a few thousand flops, so no RAM wrapper is used. The larger
structures are the shadow and active sets (about 190 bits each per carrier)
and 36 counters of 32 bits.

==================  =========================================================
module              contents
==================  =========================================================
rdm_ra_ctrl         sample counter, frame marks, connections
rdm_ra_ctrl_regs    APB decode and access sequence, read data, IRQ_STATUS,
                    IRQ_ENABLE, OVERRUN_COUNT
rdm_ra_ctrl_shadow  shadow sets, stored field by field
rdm_ra_ctrl_apply   apply states, active sets, markers, previous quotas,
                    bank locks
rdm_ra_ctrl_admit   admission pipeline and the PAGES_USED sum
rdm_ra_ctrl_count   per-carrier counters and LAST_FRAME, LAST_COUNTS
==================  =========================================================

APB access
----------

An access is decoded in its first access-phase cycle, where the address,
strobe, read-only, apply state and bank lock checks are made and where
shadow writes, counter clears and IRQ writes take effect. PREADY is a
registered state, so every access has one wait cycle at least.

PADDR, PWRITE, PWDATA and PSTRB are registered in the setup phase, which APB
requires before every access phase and in which it already holds them at
their access values. The decode then starts from flops. Taken from the ports
in the access phase, behind an input delay of 6.5 ns, the read data mux,
the shadow writes and the counter clears missed the clock by up to 0.2 ns.
The checker asserts that every access phase follows a setup phase and that
the request does not change between the two.

===================  ====================================================
access               completes in
===================  ====================================================
register or shadow   the second cycle of the access phase
coefficient          the cycle after ``coef.ack`` (at most 66 cycles)
COMMAND              the seventh cycle, or the second if refused for its
                     strobes, carrier number, bits or the carrier's state
===================  ====================================================

Admission pipeline
------------------

We keep to one multiplier or two adders per stage. The products by 104 and
by 100 are written as shifts and adds.

=======  ================================================================
stage    work
=======  ================================================================
1        shadow set of the carrier, N_S·L_S, R·C, 104·L_S, range checks
2        step cycles, input samples a frame, geometry and quota checks,
         each carrier's pool charge
3        N_S·(step + (NUM_CAR − 1)·S_MAX), the frame period, the pool sum
4        I_MAX times the slot bound
5        compares against the period and the active bound, decision
=======  ================================================================

The bound and the period are exact for every field value, with 26 and 28
bits, so a field out of range can never wrap into an admitted set.

PAGES_USED sums a charge per carrier in one cycle. Each charge is the largest
of the active quota, the previous quota while the carrier drains, the held
pages and, in PENDING, the shadow quota. We compare the four terms pairwise
side by side instead of chaining maxima through ``in_force``, because the
chain and the sum missed the clock by 0.7 ns.

Counters
--------

The event inputs of the counters come from other units' registers, and the
unit constraints give them 6.5 ns of the cycle. A 32-bit carry chain behind
that does not fit, so every per-carrier counter and OVERRUN_COUNT registers
its increment and adds it in the next cycle. A count therefore lags its
events by one cycle, and we take a counter read in the second cycle of the
access phase instead of the first. There the count holds exactly the events
from before the first access cycle, which is the rule of the interface. The
carrier and counter are selected from registers loaded in the first cycle,
and PRDATA comes from the counter through that select, with no adder on the
read path. Access lengths do not change.

A clear in the first access cycle zeroes the count and also drops the
registered increment, whose event came the cycle before. The increment of the
clear cycle is added in the next cycle, so the count becomes that increment.
The cases at the edge, for an access whose first access-phase cycle is A:

=========================  ==========================================
event reaches control      outcome
=========================  ==========================================
cycle A − 1, read in A     counted in the read (added at the end of A)
cycle A, read in A         not counted in the read
cycle A − 1, clear in A    cleared
cycle A, clear in A        the count becomes its increment
=========================  ==========================================

SAMPLE_COUNT cannot lag, because it stamps the sample accepted in the same
cycle (``mark.stamp``, ``sched.sample_count``). It keeps a second register
with the carry into each bit of the count, formed from the two registers
alone, so ``sched.sample_valid`` only enables their 64 flops. Written as an
add under an enable, the count is synthesized with the enable at the start of
the carry chain.

Unit synthesis at four carriers (``make pnr-synth-ra_ctrl``) meets the clock
with 1.55 ns to spare. The worst path runs from ``out_ctl.held`` through the
PAGES_USED sum, which stays in one cycle because the specification takes
PAGES_USED one cycle before the read.

Apply
-----

A carrier leaves PENDING only while the collector reports no frame, and its
channelizer fields reach ``rdm_sched_if`` through the active set. There is no
park handshake as in the demodulator's apply sequencer, because a frame
boundary already is the idle point. In this block no APPLY marker reaches the
output unit, so control takes no retirement, and one that came would set
INTERNAL_OVERFLOW.

A changed channelizer field sends a marker under one of two rules:

* A commit that saw ``cfg.in_collection[c]`` high in PENDING waits for the
  sample stamped e + 128, where e is ``cfg.last_stamp[c]``, the stamp of the
  last sample that the collector stored. At the apply that sample is 1 to
  128 samples ahead, so we keep only the low 8 bits of e + 128 and compare
  them with the low 8 bits of the sample counter. The first match is the
  injection sample. Both sides are registers, so the compare adds only an AND
  with ``sched.sample_valid`` before ``inject_due``, and no carrier needs a
  32-bit compare on the sample counter.
* A flush, and a commit that saw no frame, issue the marker at the first
  accepted sample from the apply cycle on.

Both rules leave the marker waiting until the injection sample comes, and the
carrier then stays out of IDLE and takes no further apply. A flush accepted
during the wait of a commit's marker would otherwise turn it into a flush
marker, so the flush flag of the marker is saved at the apply.

The old set's quota stays in force until the carrier drains, because the
last old frame can still deliver bursts. The old coefficient bank is
unlocked at the apply. The channelizer uses it until the marker passes, but
the outputs in that time belong to no frame or to the frame dropped as
RETUNE.

The channelizer is built with eight coefficient banks (``rdm_pkg::NUM_BANKS``).
Control never names a bank at or above RA_BANKS and maps no address to one,
so those banks stay unused. They cost 256 of the coefficient RAM's 512 words
of 72 bits in the large build (18,432 bits) and 384 words in the small build
(27,648 bits).

Checks
------

The bound checker holds the APB handshake and wait bound, the coefficient
request, the rule that the active set changes only from PENDING and never in
a cycle after one with ``collecting`` high, one-cycle flush pulses, the
stability of the channelizer fields while a marker is due, that DRAINING
ends only without a frame in SIC, that the quotas in force fit the pool, the
marker order, the carrier numbers of all events and the interrupt level. For
the injection sample it keeps its own record of whether the carrier saw a
frame in collection while pending, and asserts that ``inject_due`` rises in
exactly the cycle after the sample that the rule names, never at another
time, and that at a waited apply the sample stamped e + 128 is still ahead.

For the counters it keeps a model of each one as the interface states it,
counting every event in the cycle it reaches control, and asserts that a read
of a counter or of OVERRUN_COUNT returns the model's value of its first
access cycle. It also asserts that the sample counter's carry register
matches the count and that the count steps by the accepted samples.

What was run on the unit alone: Verilator -Wall and slang at NUM_CAR = 4 and
1 with the checker bound, the elaboration check at both builds through a
wrapper that sizes the interfaces for the build, and a smoke test in both
simulators (register reads and writes, APB errors, a refused and an accepted
commit, the apply at a frame boundary, the marker, a refusal by the active
bound, a flush, counters). Admission has no unit testbench. The top-level
tests cover it. The counter rules were also run on the unit alone with
random events on every counter input against random counter reads and clears
and short resets, with the checker bound (five seeds of about 15,000 reads
and 5,000 clears each in Verilator). That bench is not kept in the tree.
