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

Apply
-----

A carrier leaves PENDING only while the collector reports no frame, and its
channelizer fields reach ``rdm_sched_if`` through the active set. The marker
is issued at the first accepted sample from the apply cycle on, as in the
demodulator's apply sequencer, but without the park handshake, because a
frame boundary already is the idle point. In this block no APPLY marker
reaches the output unit, so control takes no retirement, and one that came
would set INTERNAL_OVERFLOW.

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
marker order, the carrier numbers of all events and the interrupt level.

What was run on the unit alone: Verilator -Wall and slang at NUM_CAR = 4 and
1 with the checker bound, the elaboration check at both builds through a
wrapper that sizes the interfaces for the build, and a smoke test in both
simulators (register reads and writes, APB errors, a refused and an accepted
commit, the apply at a frame boundary, the marker, a refusal by the active
bound, a flush, counters). Admission has no unit testbench. The top-level
tests cover it.
