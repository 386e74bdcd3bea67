Canceller
=========

The canceller runs one command at a time and every step of a command in
order, because each step needs the result of the one before. It has its own
front end (``rdm_ra_front``) for the channel estimate and shares the SIC port
between the front end's reads and its own read-modify-write. Estimation is a
sequenced datapath with one pair of multipliers. Regeneration is a pipeline
that writes one sample a cycle.

Structure
---------

======================  ========================================================
module                  work
======================  ========================================================
``rdm_ra_can``          command, sequence of passes, timing and offset updates,
                        SIC port, events and results
``rdm_ra_can_sym``      trellis encoder, interleaver, sync word and phase
                        indices a_k in a 128 × 3 bit store with two read ports
``rdm_ra_can_est``      z_k, segment sums and means, the segment store, the
                        gain reciprocals and the sequencing of products
``rdm_ra_can_mac``      products of the segment means into timing error, power
                        and phase slope, and the segment gains
``rdm_ra_can_step``     the timing step (divider) and the offset step (CORDIC)
                        of an iteration
``rdm_ra_can_div``      restoring divider, one quotient bit every SLICES cycles
                        (the timing step and the reciprocals of the gain track)
``rdm_ra_can_add``      wide adder with a registered carry between slices
``rdm_ra_can_track``    gain track c_k of a copy, six stages into an 8-entry
                        queue
``rdm_ra_can_regen``    span, pulse coefficients, the nine-tap pulse sum,
                        rotation and the subtraction with saturation
``rdm_ra_can_rot``      pipelined CORDIC rotator of 17 stages
======================  ========================================================

Sequence
--------

A command goes through these steps. The front end takes ``4·N + 60`` cycles
for a pass over the N payload symbols.

===================  =============================================================
step                 work
===================  =============================================================
symbols              N cycles of encoding, then K cycles of differential encoding
iteration 0          prompt, early and late passes with 8-symbol segments, then the
                     timing and offset steps (the divider and the CORDIC run together)
iteration 1          the same, with the phase slope taken at a lag of D segments
own gain pass        prompt pass with segments of 2^s symbols, then two reciprocals
                     and J gain products
own regeneration     36 coefficient loads while the window fills, then one sample a
                     cycle over the span and a pipeline of 24 cycles
twin                 gain pass and regeneration at the twin's position
===================  =============================================================

The regeneration pipeline holds the nine weights under the current sample in
a shift register. The pulse has only four phases against the stored samples
in one copy, so the 36 coefficients are loaded from the pulse table once per
copy and the sum takes 18 multipliers. The sample's read is issued 20 cycles
after it enters the pipeline. The read data is registered once, so that the
stored value meets the regenerated one, and the write follows three cycles
after the read. Every sample of a span is read once and written once, in
ascending order, so no write can meet a read of the same sample.

Storage
-------

All storage is in flops: the phase indices (384 bits), 16 segment registers
of two 24-bit rails, the nine-entry window, the 36 coefficients, and the
8-entry weight queue.

A gain pass ends a segment every 2^s symbols up to the last whole segment,
which then runs on to the last payload symbol, so a remainder shorter than
2^s joins it. The gain command takes J − 1 and the last segment's length from
``N >> s`` when the pass starts, and its reciprocal comes from the divider as
before. We made this change for the close pair of two bursts 15 dB apart
(R·C = 40, s = 5). With a separate 8-symbol remainder, the weaker burst's
symbols enter that segment's gain with only eight symbols of averaging, which
leaves a residual of about 1/8 of the weaker burst's power (−9 dB) over the
end of the stronger burst's track.

Both iterations use 8-symbol segments. In a prompt pass each whole segment's
mean is written to its segment register, and the phase slope multiplies it by
the mean D segments back, which is read from the same registers into a lag
register when the segment is taken up. D is 1 in iteration 0 and
``2^(floor(log2 N) − 4)`` in iteration 1, the largest power of two not above
J/2, so the division of the angle by 8·D is part of the rounding shift
(``9 + log2 D``) of the offset step.

Timing
------

The unit is built for 61.44 MHz at the slow corner. Synthesis builds a sum as
a ripple chain wherever its own estimate shows time for it, and the timing
report then charges about 0.4 ns a bit, so we keep every carry chain under
about 30 bits a cycle and take each wide product in two parts:

* The products of the segment means run through four stages of
  ``rdm_ra_can_mac``: operand registers, two part products a lane (the
  multiplier cut at bit 9), the low 20 bits of the sum with its carry
  registered, then the high 21 bits. A job on the same estimate may follow in
  the next cycle, because its high slice is also added a cycle after its low
  slice. A gain's S_j is split at bit 12 over the two lanes, so the
  multiplicands are 18 bits wide.
* The timing step forms ``|err|`` and the numerator ``2·|err|·7404 + 256·pw``
  with adders that register the carry every 14 or 19 bits
  (``rdm_ra_can_add``). The estimates hold still through an update, so the
  step waits a fixed 7 cycles before it takes the numerator. The divider
  compares in three slices and takes three cycles a quotient bit, 15 cycles in
  all, within the 17 of the CORDIC that runs beside it.
* The offset step forms ``|Re P|``, ``|Im P|`` and their compare with the
  same adders, and shifts the slope in a state ahead of the negation.
* The regeneration registers the frame store's read data before the
  subtraction, and takes out the CORDIC gain in two parts of each rail.
* The command's sizes (R·C, K, F and the last position) are computed from the
  registered fields a cycle after acceptance.

In ``make synth-ra`` no endpoint inside ``rdm_ra_can`` is among the failing
endpoints. Before these changes the unit held the worst 131 of them, down to
−5.18 ns (the divider's compare and the error accumulator). The extra stages
add 36 cycles to the largest command, which took 5,751 before.

Results
-------

===============================================  ============  ==============
item                                             target        measured
===============================================  ============  ==============
cycles of the largest command (L_S = 128, twin)  7,168         5,787
residual, AWGN, Es/N0 = 30 dB, s = 7, mean       −30 dB        −37.2 dB
residual, AWGN, worst of 40 bursts               −30 dB        −33.0 dB
residual, fading, Es/N0 = 20 dB, s = 3, mean     −15 dB        −12.0 dB (missed)
===============================================  ============  ==============

The cycle count is the worst case that the unit bench prints in ``make test``.
The residuals come from the bit-exact model of the specification, which the
bench matches sample for sample. The fading target is missed by the
floating-point receiver of the plan too (−11.9 dB), so it needs a change of
the gain track, not of the fixed point.

Verification
------------

The unit bench (``dv/tb/ra_can``) drives commands from cases written by the
bit-exact model and serves the SIC port from a frame store in the bench, with
random content beyond the frame and noise on the read data of cycles without
a read. It compares every sample of the frame after the command, the store
beyond the frame, the refined estimates, the touch flags and the event
counts. Even seeds first reset the unit in the middle of each command and
then run it again from the start. The cases are:

* a lone burst at δ = −G in the first slot and at δ = +G in the last slot,
  with the spans clipped at the frame's ends,
* a twin after the own slot, before it, and in the adjacent slot with
  overlapping spans,
* a burst above full scale, whose subtraction saturates,
* s = 3 to 7,
* the largest R·C (112) with and without a twin.

The bound checker asserts the command handshake, one cancel event per copy,
no SIC access outside a command, writes inside the frame, reads of the
regeneration inside the frame, ascending writes within a copy, and that a
saturation event comes with a write.

Two more checkers hold the sliced arithmetic against whole-width arithmetic.
``rdm_ra_can_mac_chk`` compares the four estimates with sums of whole
products whenever no product is in flight, and every gain with its rounded
product. ``rdm_ra_can_step_chk`` compares the numerator and denominator when
the divider starts and the CORDIC's inputs when it starts, checks the timing
step against the bounds of its quotient, and asserts that the estimates hold
still through an update.
