Doppler and differential detector
=================================

The detector processes one symbol at a time with one shared 21 by 21 bit
multiplier and one iterative CORDIC. Symbols are rare compared with the clock
(at most 230,400 a second against 61.44 MHz), so a sequenced datapath is far
smaller than a pipeline and still uses under a third of the cycles.

Structure
---------

The sequencer (``rdm_ddet``) holds the queues, the context store and the
per-symbol datapath. Two units hang off it, each behind an interface of its
own:

* ``rdm_ddet_mul`` runs one complex pass of four products on the shared
  multiplier (``rdm_ddet_mul_if``). The sequencer holds the operands for the
  pass and takes the products in its last cycle.
* ``rdm_ddet_phase`` finds phi and the two phasors P1 and P2 with the
  iterative CORDIC (``rdm_ddet_phase_if``). It starts the cycle after the
  Doppler average is written and reads Z until it is done.

The soft limiter (``rdm_ddet_limit``) finds the shift of a symbol in one
cycle and rounds and clamps both rails in the next, on strobes from the
sequencer.

Sequence
--------

==========  ======  ==============================================
step        cycles  work
==========  ======  ==============================================
fetch       3       take the symbol from the input queue
read        2       channel context, output registered; Z zeroed after a burst
z product   7       four products of x+ and conj(x-), the low halves of z summed
z sum       1       high halves of z with the registered carry, low half of z − Z
average     3       high half of z − Z, then the sum in two halves; cleared on a rise of ``present`` in acquisition
normalize   3       rail magnitudes, largest rail, shift to 17 bits
vectoring   17      phi = arg Z
rotation    17      P1 = rot(phi)
rotation    17      P2 = rot(-2 phi)
filter      7       y = x+ + x-·P1
detection   8       d = y·conj(y_prev), the sum in two halves
scale       2       shift by the slow level less one, then round and saturate to 12 bits
residual    7       d2 = R(d1·P2, 14), 13 bits
limit       1       shift k from the bit length of the larger rail magnitude
soft        1       both rails rounded by k and clamped to ±63
emit        1       context write back, output push
==========  ======  ==============================================

A symbol takes 97 cycles. At the full rate budget the average load is
0.375 symbols per input sample, or about 36 of every 100 cycles.

Context store
-------------

One word of 135 bits per channel holds Z (two rails of 40 bits), the previous
filter output y (two rails of 20 bits), the previous symbol's ``present`` and
mode, and the slow level L (13 bits, 8 of them fractional). An APPLY marker writes the word to
zero and leaves at once. The detector reads no configuration.

Burst boundaries
----------------

The detector sees a burst only through the loop mode of each symbol, which
timing recovery takes from the framer's burst state F symbols earlier. The
mode drives two rules:

* A symbol in acquisition whose predecessor was in tracking (the burst state
  fell) loads Z as zero at the context read, whatever its ``present``. This
  keeps the Doppler estimate of a strong burst from reaching a weak one that
  follows it closely, while ``present`` stays high between them.
* A symbol in acquisition sets L to its own exponent, and a symbol in
  tracking moves L by 1/32 of the way to its exponent. ZMUL updates L and
  ZSUM rounds it to the shift, both long before SCALE needs it. Within a
  burst L follows the shadowing but not the Rician fading, so a faded symbol
  reaches the decoder with less weight than a strong one.

The soft limiter then shifts both rails by the same k, so that a strong symbol
keeps its angle where a clamp of each rail alone would move it towards a
diagonal.

Queues
------

The input queue holds NUM_CH symbols. In the worst case every channel's symbol
arrives within one sweep (channels restarted on one sample). Draining 48 of
them takes 48 × 97 = 4,656 cycles, about 47 samples at S = 100, while the next
symbol of any one channel comes at least 3 of its 4-sps samples later, which
is 48 input samples at 9,600 sym/s. At S_min with fewer channels the ratio is
the same or better, because S_min grows with the rate units in use. A channel
therefore never has two symbols in the queue from one bunch, and timing
recovery is never held up by the detector for longer than the drain.

The output queue holds 4 items and a symbol is taken only when it has a free
slot. The unit's share of the D_APPLY latency is the queue drain, at most
4,656 cycles at S = 100, which is 47 samples of the 128. The detector is the
slowest stage in the aligned case, so the units around it overlap with its
drain rather than add to it.

Timing
------

Synthesis builds wide adders as ripple chains, so no cycle holds a carry
chain much longer than 33 bits. Sums of 37 bits and more (z, z − Z, the new
Z and d) are split after bit 20 with a registered carry. The difference and
sum registers of the Doppler average load in every cycle rather than in their
own state. With a state enable, synthesis shared one adder between the two
steps behind the state decode, and that path missed the clock by 1.1 ns.

In ``make synth`` the large build meets 61.44 MHz at the slow corner. The
worst path of the whole block is in the detector, the rail magnitude of Z in
the phase unit, at +0.84 ns. The context word grew from 121 to 135 bits for
the burst rules and the slow level, which costs one more 64×32 macro (27
instead of 26 in the large build).

Verification
------------

The testbench (dv/tb/ddet) drives the items of dv/tests/cases/ddet_mixed,
written by dv/tb/ddet/gen.py from the bit-exact model, on six channels of the
large build with markers, back-to-back runs of one channel, random output
backpressure and a reset with items in flight, and compares every output bit
for bit. The segments cover Doppler offsets up to 0.95 of the symbol rate,
constant data, full-scale and tiny points, all-zero input, random ``present``
gaps and mode changes, and pinned exponents of 0 and 31. Among them are
burst ends with ``present`` low, tracking runs whose exponents move L, and
every limiter shift from 0 to 6.

