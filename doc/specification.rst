Raichur-DEMOD specification
===========================

Raichur-DEMOD demodulates bursts of trellis-coded 8-DPSK on up to 48 FDMA
channels taken from one complex baseband stream of 614.4 kS/s. The receiver
follows the feed-forward structure of "An 8-DPSK TCM Modem for MSAT-X"
(sections Demodulator and Modulator): radiometer power and fade detection,
square-law symbol timing with a random-walk filter, feed-forward Doppler
estimation from the two ISI-free points of a 100% root-raised-cosine pulse, a
Doppler-translated pseudo-matched filter, differential detection with residual
Doppler removal, correlation of preamble and postamble with censoring, and
soft Viterbi decoding with the correlation metric. We keep its structure and
replace its rates, interleaver and partitioning by our own.

The design is one clock domain (``clk``, 61.44 MHz) with one synchronous
active-low reset. Seven time-shared units form a chain, and every channel is
processed by the same hardware in turn. A channel's output depends only on the
input stream, its own configuration sequence and its own state. No result
depends on the cycle in which a channel is served, so one channel can be
modelled alone and the model is bit-exact per channel.

.. code-block:: text

   s_axis -> CHAN -> PWR -> TIM -> DDET -> FRM -> DEC -> OUT -> m_axis
                               ^               |
                               +-- burst state-+
   APB -> CTRL (registers, shadow store, apply sequencer, admission, counters, irq)

This document gives the behaviour that verification needs. Ports, registers
and the output format are in the interface document (doc/interface.rst).
Queue depths and pipelines of each unit are given in the unit design notes
under doc/design/.

Builds
------

==============================  ===========  =========
parameter                       large        small
==============================  ===========  =========
channel contexts (``NUM_CH``)   48           8
rate budget (``RATE_BUDGET``)   96 units     16 units
output pool (``POOL_WORDS``)    8,192 words  2,048 words
pool pages of 16 words          512          128
==============================  ===========  =========

=============  ==========  ===============  ==================  ======================
symbol rate    rate units  FIR decimation   input samples/sym   input samples per 4-sps
=============  ==========  ===============  ==================  ======================
2,400          1           8                256                 64
4,800          2           4                128                 32
9,600          4           2                64                  16
=============  ==========  ===============  ==================  ======================

Arithmetic conventions
----------------------

All datapath arithmetic is on two's complement integers. The following
operators are used throughout and are exact definitions for the model.

* ``a >>> s`` is an arithmetic right shift (floor of a / 2^s).
* ``R(v, s)`` rounds by ``(v + 2^(s-1)) >>> s`` for s >= 1, and is v for s = 0.
* ``sat(v, w)`` clamps v to the signed w-bit range [-2^(w-1), 2^(w-1) - 1].
* ``sym(v, m)`` clamps v to [-m, m].
* A leaky average ``A += (x - A) >>> k`` means ``A_new = A + ((x - A) >>> k)``.
* Widths stated for a value are sufficient for every legal input, and no
  wrap occurs unless the text says the value wraps.

Samples and stamps
------------------

A sample is accepted in the cycle after ``s_axis_tvalid`` is high, because
the input is registered, unless the channelizer is still issuing the previous
sweep (see Input overrun). The 32-bit sample counter
counts accepted samples from zero after reset and wraps. The stamp of an
accepted sample is the counter value in the cycle it is accepted, and the
counter then increments. Items on every internal link carry the low 16 bits of
the stamp of the newest input sample they depend on.

A channel restarts when its APPLY marker issues at its injection sample
``n_i``. Its new configuration takes effect from sample ``n_i + 1``, which is
the channel's restart stamp (32 bits, readable per channel). Every per-channel
index below (input sample index k, CIC output index j, 4-sps sample index n,
symbol index j) counts from zero at the restart. A restart clears every
context of the channel, also when the channel stays enabled, except the NCO
phase P, which an apply that keeps the channel enabled keeps (see NCO and
mixer), and the deinterleaver half.

Transmit format
---------------

A burst is one differentially encoded sequence of 8-PSK symbols:

1. An acquisition prefix of ``L_pre`` symbols, each the differential symbol
   m = 4 (a phase reversal), which gives the timing wave its strongest line.
   The receiver does not need ``L_pre``. We use at least 32 in tests.
2. A sync word of ``L_sync`` symbols (8 to 32).
3. Payload as one or more interleaver blocks of R rows by C columns (R and C
   in 1 to 16, 16 <= R·C <= 256).
4. A postamble of ``L_post`` symbols (8 to 32).

Sync word and postamble symbols are taken from the even phases only. Each is a
2-bit value q and stands for the differential symbol m = 2q, so their
correlation needs no multiplier. The transmitted phase is
theta_k = theta_(k-1) + pi·m_k/4 with theta_(-1) = 0, and the pulse is a 100%
excess-bandwidth root-raised-cosine of unit energy.

Trellis code
~~~~~~~~~~~~

The code is Ungerboeck's 16-state rate-2/3 code for 8-PSK with parity checks
h2 = 16, h1 = 04 and h0 = 23 (octal), realized as a systematic feedback
encoder with natural mapping m = 4·z2 + 2·z1 + z0. Its free squared distance
is d²free = 5.172·Es. The state is (s1, s2, s3, s4) with index
s1 + 2·s2 + 4·s3 + 8·s4. For inputs z1 and z2 one step is::

   z0  = s1
   s1' = s2 ^ z0 ^ z2
   s2' = s3 ^ z1 ^ z2
   s3' = s4 ^ z2
   s4' = z0

The predecessor of state s' for input u = 2·z2 + z1 is unique::

   s1 = s4'
   s2 = s1' ^ s4' ^ z2
   s3 = s2' ^ z1 ^ z2
   s4 = s3' ^ z2

Every block is a terminated codeword that starts in state 0. Its last two
symbols return the encoder to state 0: from state (s1, s2, s3, s4) before
them, the first has z2 = s1 ^ s2 and z1 = s2 ^ s3, and the second has
z2 = s1 and z1 = s2 ^ s4. A block therefore carries 2·(R·C − 2) payload bits,
and no decoder state survives between blocks. Symbol t of the block
(t < R·C − 2) carries z1 = b[2t] and z2 = b[2t+1] of the block's share of the
payload bits.

Interleaver
~~~~~~~~~~~

Coded symbol t = r·C + c of a block (row r, column c) is sent in column
order, at transmission index c·R + r. The receiver writes received symbol i of
the block at row i mod R, column i div R (counters, no multiply) and the
decoder reads rows in order.

Channelizer (CHAN)
------------------

Sweep
~~~~~

For each accepted sample the channelizer issues one slot per channel that is
enabled or has an injection due for that sample, in ascending channel order.
The sweep of a sample is issued when its last slot has left the sweep
sequencer. A channel's enabled bit takes its new value in the slot in which
its APPLY marker issues. In that slot the sample is first processed under the
old set (if the channel was enabled) and the marker then follows every item
that the sample produced.

NCO and mixer
~~~~~~~~~~~~~

Each channel has a 32-bit phase ``P`` and frequency word ``FREQ``. Input
sample k of the channel uses ``P_k``, and ``P_(k+1) = P_k + FREQ`` (mod 2^32).
The channel's centre frequency is FREQ·614,400/2^32 Hz with FREQ signed. An
apply that keeps an enabled channel enabled keeps P, so the first sample of
the new set uses the old phase advanced by the old frequency word. An apply
that enables a disabled channel starts P at zero. A flush that keeps a
channel enabled also keeps P, and an apply of a disabled set to a disabled
channel still issues its marker. The mixer output is
x·exp(−j·2π·P/2^32), computed by a CORDIC rotator, which keeps spurs far more
than 70 dB below the carrier without a sine table.

The rotation angle is theta = P[31:14] (18 bits of a turn).

1. Quadrant: with q = theta[17:16], (x0, y0) is (I, Q), (Q, −I), (−I, −Q) or
   (−Q, I) for q = 0, 1, 2, 3.
2. X = 4·x0, Y = 4·y0 (20 bits signed), Z = −16·theta[15:0] (angle in 2^-22
   turn, 24 bits signed).
3. For i = 0 to 15, with A_i = round(2^22·atan(2^-i)/(2π)): if Z >= 0 then
   X, Y, Z = X − (Y >>> i), Y + (X >>> i), Z − A_i, else
   X, Y, Z = X + (Y >>> i), Y − (X >>> i), Z + A_i (all from the values before
   the step).
4. The mixer output is (R(X, 2), R(Y, 2)), 18 bits signed. Its gain is the
   CORDIC gain K = 1.64676.

CIC decimator
~~~~~~~~~~~~~

The CIC has order 4, decimation 8 and differential delay 1. Its integrators
and combs are 30 bits wide and wrap. In every slot of an enabled channel the
integrators are updated in cascade on both rails, I1 += m, I2 += I1, I3 += I2,
I4 += I3, each stage taking the new value of the stage before. After input
sample k with k mod 8 = 7 the combs run: c0 = I4, then for each stage
c_s = c_(s−1) − D_s and D_s = c_(s−1), with the delays D_s holding the
previous decimated values. The CIC output is R(c4, 14) read as a signed 30-bit
value, 16 bits signed. Its gain of 4096 and the shift of 14 keep it within 16
bits for any input, so it needs no saturation. Integrators and delays are zero
at a restart.

FIR decimator
~~~~~~~~~~~~~

The FIR of a channel at decimation D has N = 32·D taps of 18 bits signed,
h[0..N−1], the first N taps of the channel's coefficient bank. That is 256
taps at 2,400, 128 at 4,800 and 64 at 9,600 sym/s, so the filter spans 8
symbols at every rate. With x_j the CIC output j of the channel (zero before
the restart), an output is computed after each CIC output j with
j mod D = D − 1::

   acc = sum over t = 0..N−1 of h[t]·x_(j−t)      (exact, 42 bits)
   y   = sat(R(acc, 17), 16)

The accumulator needs 42 bits because 256 full-scale products exceed 2^39.
The outputs form the channel's 4-sps sample stream x_n (16-bit I and Q).
Each CIC output enters the channel's delay line only when the FIR takes it
from its input queue, so a backlog never overwrites a tap that an earlier
output still needs. The coefficient sets for the three rates, with the CIC
droop compensation and a DC gain near one, are generated by the model's
coefficient design and loaded by the host.

The rejection of a neighbour's band is the ratio of two power gains through
the CIC and the FIR together. The first is the wanted channel's passband
gain, the mean over \|f\| ≤ Rs weighted by the spectrum of the 100% RRC pulse.
The second is the largest gain over the occupied band of a neighbour at the
closest legal spacing, 1.5·Rs ≤ \|f\| ≤ 3.5·Rs (±Rs about 2.5·Rs). Every
coefficient set must reject at least 40 dB. The generated sets give the
following, as measured by the model self-checks of ``make test``. Ripple is
peak to peak over \|f\| ≤ 1.125·Rs after the CIC droop.

=========  ====  =========  =======  ======================
rate       taps  rejection  ripple   stopband from 1.375·Rs
=========  ====  =========  =======  ======================
2,400      256   49.8 dB    0.48 dB  42.1 dB
4,800      128   49.5 dB    0.47 dB  41.7 dB
9,600      64    49.3 dB    0.51 dB  41.1 dB
=========  ====  =========  =======  ======================

The FIR takes four taps a cycle. A CIC output that completes an output costs
8·D + 1 cycles (65 at 2,400 sym/s), and any other CIC output costs one, so a
channel costs 9·D cycles for every 8·D input samples, which is 9/8 of a cycle
per input sample at every rate. The FIR load is therefore 54 cycles per input
sample for 48 channels and 9 for 8 channels.

The FIR input queue is sized for the aligned worst case, in which every
channel runs at 2,400 sym/s and was restarted on one sample, so that every
channel's CIC output lands in one sweep and starts a 65-cycle job. While that
batch of 65·N cycles runs, a sweep of N further entries arrives every 8
samples, and at a spacing of at least N + 16 cycles no more than
ceil(65·N / (8·(N + 16))) sweeps arrive. The batch finishes, and the entries
behind it drain at one a cycle, well before the next batch 64 samples later.
The queue therefore holds at most N·(1 + ceil(65·N / (8·(N + 16)))) entries:

==========  ==  ==============  ============
build       N   bound           queue depth
==========  ==  ==============  ============
large       48  384 entries     512
small       8   32 entries      32
==========  ==  ==============  ============

Coefficient banks
~~~~~~~~~~~~~~~~~

There are 8 banks of 256 taps. A channel at 4,800 or 9,600 sym/s uses the
first 128 or 64 taps of its bank. A bank named by any channel's active
configuration (while that channel is enabled), by the configuration that an
APPLY marker replaced (until that marker is retired), or by any channel's
shadow set whose SH_CTRL word has been written since reset is locked, and a
host write to a locked bank is refused. The old bank stays locked after the
marker issues because the FIR still owes outputs of samples taken before it.
Host writes to a free bank take FIR idle cycles. The bank a channel uses is
read from its active configuration at every FIR output.

Input overrun
~~~~~~~~~~~~~

A sample that arrives before the sweep of the previous sample has issued is
not accepted. It is lost for every channel, gets no stamp, sets the sticky
``INPUT_OVERRUN`` cause and increments the overrun counter.

The harness may present samples faster than real time. The minimum legal
spacing in cycles is::

   S_min = max(N_sweep + 16, ceil(100·U / RATE_BUDGET))

where N_sweep is the number of channels in the sweep and U is the rate units
in use. No internal queue may overflow at any spacing of at least S_min.

The FIR does not raise S_min. Its load of 9·N_sweep/8 cycles per sample is
below N_sweep + 16 for any sweep of fewer than 128 channels. It is 54 of 64
cycles for 48 channels at 2,400 sym/s in the large build (S_min = 64) and 9 of
50 cycles for 8 channels at 2,400 sym/s in the small build (S_min = 50).

Channel spacing
~~~~~~~~~~~~~~~

Two channels with symbol rates Rs_a and Rs_b are legal neighbours when their
centre frequencies differ by at least 2.5·max(Rs_a, Rs_b). The full rate
budget fits the 614.4 kHz band at this spacing (48 channels of 4,800 sym/s use
576 kHz).

Power and fade detector (PWR)
-----------------------------

For each 4-sps sample x_n of a channel the radiometer computes
s = I² + Q² (32 bits unsigned) and ``p += (s − p) >>> 4`` (32 bits unsigned,
p = 0 at a restart). ``present`` sets when it is low and p > DET_THR, clears
when it is high and p < FADE_THR, and otherwise holds; it is low at a restart.
Both thresholds are compared with the updated p. The level exponent is
floor(log2 p), or 0 when p = 0 (5 bits). The sample
leaves with the new ``present`` and level exponent. A set with
FADE_THR > DET_THR is refused at commit.

Timing recovery (TIM)
---------------------

Timing recovery turns the 4-sps samples of a channel into symbols, each made
of the two ISI-free points x− and x+ of the 100% RRC pulse. For this pulse the
neighbouring symbols are zero at a quarter symbol either side of a pulse
centre, so a symbol centred at c has its points at c − 1 and c + 1 samples.

Timing wave
~~~~~~~~~~~

For each sample x_n: s = (I² + Q²) >> 2 (30 bits), and the rotated value
r = s·exp(−jπn/2), that is (s, 0), (0, −s), (−s, 0) or (0, s) for n mod 4 =
0, 1, 2, 3. While the sample's ``present`` is high the channel averages::

   W += (r − W) >>> 5      (complex, 32 bits signed a rail)
   P += (s − P) >>> 5      (32 bits unsigned)

and while it is low both hold. With the pulse centre at c samples,
arg W = −2π·c/4.

In acquisition mode, when ``present`` rises (high on this sample, low on the
channel's previous sample), W and P are cleared just before the update, so
that the averages of one burst cannot pull the next. The mode for this rule
is that of the last symbol emitted, acquisition before the first, and the
previous sample's ``present`` is low after a restart.

A fall of the burst state clears the Doppler average Z (detector, step 2) but
not W and P. The loop reacquires within the next prefix without that clear,
and a clear there shifts the loop's dither enough to let the framer open some
bursts inside their prefix.

Symbol position and interpolation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The channel keeps the position ``pos`` of the next symbol centre in eighths
of a sample (1/32 symbol), starting at 32 after a restart. Symbol j is emitted
when sample n = floor(pos/8) + 3 arrives. With k = floor(pos/8) − 1 and
mu = pos mod 8, its points are::

   x− = farrow(x_(k−1), x_k, x_(k+1), x_(k+2), mu)
   x+ = farrow(x_(k+1), x_(k+2), x_(k+3), x_(k+4), mu)

The Farrow interpolator is cubic Lagrange in Horner form, exact in integers,
per rail::

   C1 = −2·a − 3·b + 6·c − d          (a, b, c, d the four samples in order)
   C2 =  3·a − 6·b + 3·c
   C3 = −a + 3·b − 3·c + d
   total = 3072·b + mu·(64·C1 + mu·(8·C2 + mu·C3))
   out   = R(total, 11)               (18 bits signed, gain 1.5)

The symbol leaves with the stamp, ``present`` and level exponent of sample n
and with its loop mode.

Phase detector and loop
~~~~~~~~~~~~~~~~~~~~~~~

After emitting symbol j (W and P already updated by sample n) the channel
computes tau = pos mod 32 and::

   E = Im(W)·COS[tau] + Re(W)·SIN[tau]
   COS[t] = round(4096·cos(2π·t/32)),  SIN[t] = round(4096·sin(2π·t/32))

E is Im(W·exp(+j2π·tau/32)). The vote v is +1 when E < 0 and −1 when E > 0,
and 0 when E = 0 or when \|Re W\| + \|Im W\| < (P >> 3). The second rule stops the
loop from walking on an unmodulated carrier, whose timing wave holds only
noise.

The loop mode of symbol j is tracking when j >= F and the framer's burst
state after symbol j − F is 1, with F = 4; otherwise it is acquisition.

* Acquisition: the step is delta = v·ACQ_STEP (ACQ_STEP in 1 to 4), the
  vote counter is cleared, N is set to N_TRACK and the fade counter is
  cleared.
* Tracking: the vote counter adds v. When it is then at least +N the step is
  +1 and the counter clears; when it is at most −N the step is −1 and the
  counter clears; otherwise the step is 0. N here is the value before this
  symbol's fade rule, which is applied next.

Fade rule, in tracking, after the vote: the fade counter clears when the
symbol's ``present`` differs from the previous symbol's. Then, if ``present``
is low or N > N_TRACK, the fade counter increments, and on reaching FADE_STEP
it clears and N becomes min(2·N, N_MAX) when ``present`` is low, or
max(N >> 1, N_TRACK) when it is high. So N doubles every FADE_STEP symbols
through a fade, which freezes timing, and halves back to N_TRACK afterward.

Finally ``pos += 32 + delta``. A step across a sample boundary makes one
symbol take 3 or 5 samples.

Burst-state feedback
~~~~~~~~~~~~~~~~~~~~

The framer's burst state after symbol k, b_k, is 1 when the framer is inside a
burst after consuming symbol k (the sync word has completed at or before k and
no end has occurred at or before k). Timing recovery may not emit symbol j of
a channel, j >= F, until the framer has consumed symbol j − F of that channel
under the same configuration, so the mode is exact whatever the load. The
framer exports per channel a configuration epoch bit, the count of symbols
consumed since the restart (8 bits, wrapping) and the burst states of the last
8 symbols.

Doppler and differential detector (DDET)
----------------------------------------

For symbol j with points x− and x+, ``present``, level exponent e and mode:

1. Data stripping: z = x+·conj(x−) (37 bits signed a rail).
2. Averaging while ``present`` is high: ``Z += (z − Z) >>> 6`` (40 bits signed
   a rail), holding while it is low. The long average is worth about 2 dB
   against 16 symbols at the BER target, and the clears below keep it from
   holding a previous burst's offset. Z is set to zero when the symbol is in
   acquisition mode and the previous symbol was in tracking mode (the burst
   state fell), whatever the symbol's ``present``, before this symbol's
   update. In acquisition mode Z also clears before the update when
   ``present`` rises (high on this symbol, low on the channel's previous
   symbol). After a restart the previous symbol's
   ``present`` is low and its mode is acquisition.
3. Angle phi = arg Z by a CORDIC in vectoring mode, as 16 bits of a turn.
   With Z = 0, phi = 0. Otherwise let m = max(\|Re Z\|, \|Im Z\|), let
   sh = max(0, bitlen(m) − 17), and take (x, y) = (Re Z >>> sh, Im Z >>> sh).
   If x < 0, negate both and start the angle accumulator a at 2^21, else at 0.
   With X = 4·x and Y = 4·y, for i = 0 to 15: if Y < 0 then
   X, Y, a = X − (Y >>> i), Y + (X >>> i), a − A_i, else
   X, Y, a = X + (Y >>> i), Y − (X >>> i), a + A_i. Then phi = R(a, 6) taken
   modulo 2^16 as a signed 16-bit turn.
4. Phasors: rot(theta) for a 16-bit turn theta starts from X = 39797, Y = 0
   (round(2^16/K)), rotates by the quadrant theta[15:14] (0: (X, 0), 1: (0, X),
   2: (−X, 0), 3: (0, −X)), sets Z = 64·theta[13:0], runs the 16 steps of the
   mixer's rotator and gives (R(X, 2), R(Y, 2)), about 2^14·(cos, sin).
   P1 = rot(phi) and P2 = rot(−2·phi mod 2^16).
5. Pseudo-matched filter translated to the Doppler frequency:
   y = x+ + R(x−·P1, 14) (complex product, 20 bits signed a rail).
6. Differential detection: d = y_j·conj(y_(j−1)), y_(−1) = 0 (41 bits).
7. Normalization by the slow level L, an average of the level exponent
   (13 bits unsigned with 8 fractional bits). A symbol in acquisition mode
   first sets L = 256·e, and a symbol in tracking mode first updates
   ``L += (256·e − L) >>> 5``. With E = (L + 128) >> 8 and
   sh = max(E − 1, 0), d1 = sat(R(d, sh), 12) per rail. L is 0 after a
   restart, and symbols 0 to F − 1 are in acquisition mode, so that value is
   never used. In acquisition mode E = e, and a nominal symbol has a
   magnitude between 18 and 36. In tracking mode L follows the shadowing of
   a burst (32-symbol time constant) but not the faster Rician fading, so a
   faded symbol reaches the decoder with less weight than a strong one, as
   the correlation metric of the decoder needs.
8. Residual Doppler removal: d2 = R(d1·P2, 14) (complex product, 13 bits
   signed a rail).
9. Soft output: with m = max(\|Re d2\|, \|Im d2\|) and k = max(bitlen(m) − 6, 0),
   the soft symbol is sym(R(d2, k), 63) per rail, 7 bits signed, with
   ``present``. The shift k (0 to 6) scales both rails alike, so a strong
   symbol keeps its angle. A clamp of each rail alone would pull it towards
   a diagonal, across a decision boundary.

The phase phi = π·f_d·T is unambiguous for \|f_d\| < Rs and the requirement is
\|f_d\| <= Rs/8.

Burst framer (FRM)
------------------

The framer keeps per channel a history of the last 32 soft symbols, a state
(SEARCH or PAYLOAD), the deinterleaver half being filled, block counters and
the park state.

Correlation
~~~~~~~~~~~

For a pattern of L 2-bit values w_0..w_(L−1) (w_0 sent first) ending at
symbol k::

   C = sum over i of c_i,  with c_i = I, Q, −I or −Q for w_i = 0, 1, 2, 3
       taken from symbol k − L + 1 + i
   A = sum over i of |I| + |Q| of the same symbols

The pattern is detected when C > 0, 16·C >= THR·A and A >= 8·L, where THR (0
to 16) is the channel's threshold in sixteenths. A nominal symbol has
\|I\| + \|Q\| between 18 and 50, so the floor on A only rejects windows that are
nearly empty, such as the zeros after a restart or digital silence. Symbols before the restart count as
zero. Sync detection also needs the symbol's ``present`` and at least L_sync
symbols consumed since the restart and since the last CLOSE, counting the
symbol itself, so that its window holds neither the zeros of a restart nor
the end of the previous burst. Such a window can fire on a few symbols. After
a burst 20 dB above the channel's nominal level, for example, ``present``
stays high for some 25 symbols while the detector scales the noise that
follows to nearly zero, and the last postamble symbols alone can then pass
the threshold. Postamble detection is gated only by its window.

States
~~~~~~

Each symbol k of a channel goes through these steps in order.

1. Park arming: when control has a commit waiting for the channel and the
   symbol's stamp is at least the commit stamp n_c (16-bit modular compare,
   (stamp − n_c) mod 2^16 < 2^15), the channel is armed. Later symbols need
   no compare. A commit keeps arming the channel until its marker reaches the
   framer, also after a flush has replaced it.
2. SEARCH (only for a symbol that starts in SEARCH, so the symbol that
   closes a burst cannot park): an armed channel in SEARCH parks at the first symbol whose
   ``present`` is low, and reports that symbol's stamp n_p to control. A
   parked channel detects nothing until its APPLY marker. Parking waits for
   ``present`` low so that a commit never cuts a burst whose sync word is
   arriving; a channel whose power never falls needs a flush.
   Otherwise, when the sync word is detected at k, the framer sends OPEN, and
   the burst starts with the next symbol in PAYLOAD with block count 0.
3. PAYLOAD, in this order:

   a. Fade: the fade run counts consecutive symbols with ``present`` low and
      clears on a high one. When it exceeds FADE_LIMIT the framer sends
      CLOSE(LOST), discards the partial block and returns to SEARCH. A fade onset
      event is a PAYLOAD symbol with ``present`` low whose previous symbol
      had ``present`` high (the symbol that completed the sync word counts
      as the previous one).
   b. Postamble: after at least one block, when the index i of the symbol
      within the current block satisfies L_post − 1 <= i <= L_post − 1 + W,
      the postamble is correlated. On detection the framer sends
      CLOSE(NORMAL), discards the partial block and returns to SEARCH.
   c. No postamble: when the block count equals MAX_BLOCKS and
      i = L_post − 1 + W without detection, the framer sends
      CLOSE(NO_POSTAMBLE) and returns to SEARCH.
   d. Write: the soft symbol and its fade tag (``present`` low) are written
      into the current half at row i mod R, column i div R. When i = R·C − 1
      the framer sends BLOCK(half, R, C), switches halves and counts the block.

A commit whose R·C < L_post + W is refused, so every postamble decision comes
before the next half fills. The framer's burst state after symbol k is 1 when
it is in PAYLOAD after these steps.

Fades over the sync word
~~~~~~~~~~~~~~~~~~~~~~~~

In a deep fade p falls about 1.1 dB a symbol, so ``present`` drops some 8
symbols after the fade starts when FADE_THR is 9 dB below the burst's level,
and some 11 symbols when it is 12 dB below. A sync word whose last symbols
are already faded can still be detected on the symbols before the fade. The framer makes no special case of it, and
one of two outcomes is required:

* No burst is opened. This is the usual outcome when fewer than about a third
  of the sync symbols come before the fade, because the floor on A or the
  threshold is then not reached.
* The burst opens at the end of its sync word and runs as for a fade inside
  the payload. It ends NORMAL, or LOST when the fade exceeds FADE_LIMIT, and
  every block sent entirely from 20 symbols after the fade's end decodes as it
  would without the fade. Blocks that overlap the fade or those 20 symbols
  are not defined, because each block is decoded as one codeword.

An opening at any other symbol is a fault.

Markers
~~~~~~~

On an APPLY marker the framer sends CLOSE(TRUNCATED) if the channel is in
PAYLOAD, passes the marker to the decoder, loads its fields of the new set,
clears the channel's history and state (SEARCH, unparked, unarmed),
restarts its consumed count at 0 and toggles the epoch. The deinterleaver
half is kept. It changes only when a block completes, and only reset returns
it to 0, never a marker, OPEN or CLOSE. The previous symbol's ``present`` is
low after a restart.

Deinterleaver
~~~~~~~~~~~~~

The deinterleaver holds two halves of 256 words per channel. A word holds the
fade tag in bit 15, the 7-bit I rail in bits 14 to 8, the Q rail in bits 7 to
1, and zero in bit 0. The decoder finishes reading a BLOCK job's half before
the framer can write it again, because decoding a block takes less than the
time of the smallest block (16 symbols at 9,600 sym/s).

Because the half survives the marker, a channel restarted by a flush first
fills the half that holds no queued job. It reaches the half of the last
BLOCK before the flush only after its sync word and one block, at least
8 + 16 = 24 symbols after the restart. The decoder must finish reading that
block within this time. It waits behind at most one block per channel, and a
block costs at most 600 cycles, so with N channels in the sweep it is read
within 600·N cycles. At 9,600 sym/s a symbol lasts 64·S cycles, and
S >= S_min >= N + 16, so the 24 symbols last at least 1,536·(N + 16) cycles
(98,304 against 28,800 with N = 48, and 36,864 against 4,800 with N = 8).

TCM Viterbi decoder (DEC)
-------------------------

The decoder takes jobs in arrival order. OPEN, CLOSE and APPLY pass through to
the output in order with the payload of the blocks between them. A BLOCK job
reads the half in row order (t = r·C + c) and runs the trellis over its R·C
symbols.

Branch metrics for the 8 points, from soft symbol (I, Q)::

   M0 = 256·I   M1 = 181·(I + Q)   M2 = 256·Q   M3 = 181·(Q − I)
   M4 = −M0     M5 = −M1           M6 = −M2     M7 = −M3
   BM_m = R(M_m, 6)                (10 bits signed)

For a symbol with the fade tag every BM_m used by the trellis is 0 (erasure).
The hard decision h is the m with the largest BM_m computed from the soft
value, ties to the smallest m, whatever the fade tag.

Path metrics are 20 bits signed, PM[0] = 0 and PM[s] = −2^18 for s > 0 at the
start of a block. For each step and next state s', for u = 0..3 with
p = pred(s', u) and m = 4·z2 + 2·z1 + s1(p), the candidate is PM[p] + BM_m.
The new PM[s'] is the largest candidate, and the survivor is the smallest u
that reaches it. Survivors and h are stored per step.

Traceback starts at state 0 after the last step. For t from R·C − 1 down to
0, u = survivor[t][s], p = pred(s, u), the decoded point is
m_t = 4·u[1] + 2·u[0] + s1(p), and s = p. For t = 0 .. R·C − 3 in order the
decoder sends one PAY item with bits u (z1 in bit 0), the symbol's fade tag and
a mismatch flag that is set when m_t differs from h_t. The two termination
symbols produce nothing. The decoder never waits for the output.

Control (CTRL)
--------------

Shadow set and apply
~~~~~~~~~~~~~~~~~~~~

Each channel has a shadow set in the shadow store, written by the host and
frozen while an apply is in progress. A commit or flush takes the stamp n_c,
which is the sample counter value in the cycle the APB access completes. A
sample accepted in that cycle is sample n_c.

The apply handshake of a channel:

=================  ====================================================  ==============
state              leaves on                                             to
=================  ====================================================  ==============
IDLE               accepted COMMIT on an enabled channel                 WAIT_IDLE
IDLE               accepted COMMIT on a disabled channel, or FLUSH       WAIT_INJECT
WAIT_IDLE          park report n_p                                       WAIT_INJECT
WAIT_IDLE          accepted FLUSH                                        WAIT_INJECT
WAIT_INJECT        the marker issues in the channel's slot               IN_FLIGHT
IN_FLIGHT          the output retires the marker                         IDLE
=================  ====================================================  ==============

The injection sample is n_p + D_APPLY after a park report, with
D_APPLY = 128 samples, and n_c after a flush or a commit on a disabled
channel. The channel's marker issues in its own slot of the sweep of that
sample, with no arbitration across channels. A park report that arrives when
the injection sample has already been accepted sets ``INTERNAL_OVERFLOW``
and the marker issues at the next sample.

D_APPLY must exceed the latency from accepting a sample to the framer's report
of a symbol stamped with it. Every unit design note bounds its own share of
that latency at the minimum spacing, and the shares run in parallel where the
units overlap. The longest chain is the aligned case, where every channel's
symbol reaches the detector in one sweep. The channelizer then needs up to
66·N + 47 cycles for N outputs of 256 taps, 3,215 cycles for 48 and 575 for 8.
That is one output every 65 cycles, faster than the detector, which sets the
pace at about 97 cycles a symbol. The last report therefore comes about 4,880
cycles after its sample in the large build, which is about 77 samples at
S_min = 64 (48 channels at 2,400 sym/s), and about 1,000 cycles in the small
build, about 20 samples at S_min = 50. Both are inside the 128 of D_APPLY, so
D_APPLY and S_min are unchanged by the longer filters.

Latencies are stated in samples, but every accepted sample is processed
through the chain without waiting for later samples, also when the stream
stops. Only an injection waits for its sample.

A park report reaches control within D_APPLY samples of n_p. At any
spacing of at least S_min, a marker retires within R_APPLY = 1,024 samples
of its injection sample n_i. The bound follows from the unit design notes:

* The marker follows the items of sample n_i through the channelizer and
  the detector chain, so it reaches the framer within the latency that
  D_APPLY covers, which is under 128 samples.
* The decoder takes jobs in arrival order. Ahead of the marker wait at most
  one BLOCK job for each of the N channels in the sweep, and the decoder
  spends at most 600 cycles on a block (doc/design/dec.rst). The marker
  therefore leaves the decoder within 600·(N + 1) cycles, which is under
  600 samples because S_min ≥ N + 16.
* The output unit retires the marker two cycles after it takes it.

The sum is under 730 samples, and R_APPLY rounds it up to the time of the
smallest block (16 symbols at 9,600 sym/s). How long the marker takes within
that bound depends on the queues behind the channel, so a host must read
APPLY_BUSY (or wait for APPLY_DONE) before it writes the shadow set of a
channel again. A command or shadow write that comes earlier may be refused,
and a refusal changes nothing.

Shadow writes are refused outside IDLE. A commit is refused outside IDLE. A
flush is refused in WAIT_INJECT and IN_FLIGHT.

A flush accepted in WAIT_IDLE replaces the waiting commit. It applies the set
that the commit froze, which is the whole shadow set, because every shadow
write since the commit has been refused. Its injection sample is its own n_c,
and the park report that follows it is ignored. The flush is admitted again
like any command, so a refused flush leaves the commit waiting.

A command is checked against the channel's state in the first cycle of its
access phase and takes effect in the cycle PREADY is high. Between the two,
the only step that can change the outcome of a command that passed its state
check is the park report of its channel, and a park report is taken as if no
access were in progress:

* A report taken before the completion cycle of a FLUSH of its channel moves
  the channel to WAIT_INJECT, and the flush is refused.
* A report in the completion cycle of an accepted FLUSH of its channel is
  ignored. The flush takes effect and exactly one marker issues, at the
  flush's n_c.
* A report that meets a refused command is taken. A refusal changes nothing
  but COMMIT_REFUSED.
* A report for a channel that is not in WAIT_IDLE is ignored.

Admission
~~~~~~~~~

A commit or flush is refused, and changes nothing, when the new set enables
the channel and any of these holds:

* the rate field is not one of the three rates;
* R or C is outside 1 to 16, R·C < 16, or R·C < L_post + W;
* L_sync or L_post is outside 8 to 32, W > 4, or MAX_BLOCKS is outside 1 to 32;
* ACQ_STEP is outside 1 to 4, N_TRACK is 0, N_MAX < N_TRACK, FADE_STEP is 0,
  FADE_LIMIT is 0, or FADE_THR > DET_THR;
* the rate units would exceed the budget, or the pages would exceed the pool.

Rate units: each channel counts the units of its active rate if it is enabled,
or 0. A channel whose apply is not finished counts the larger of its active
and pending units, and the committing channel counts the larger of its old
and new units.

Pages: a channel's quota is one maximum burst in whole pages plus one::

   words(set) = 1 + ceil(MAX_BLOCKS·(R·C − 2) / 16)
   quota(set) = ceil(words / 16) + 1         (0 for a disabled set)

Each channel is charged the largest of its quota in force, its pending quota
(if an apply is not finished, or for the committing channel) and the pages it
holds now. Charging held pages keeps the pool from running dry when a quota
shrinks while an old burst still waits in the pool. The extra page covers the
payload a channel can gather while the whole pool drains at the minimum live
sink rate.

Output (OUT)
------------

Bursts are stored whole before they leave. Each burst is a chain of 16-word
pages from a shared pool with a link RAM and a free list. Word 0 of the first
page holds the status word, which is written at CLOSE.

* OPEN takes a page for the channel. PAY items are packed two bits each, LSB
  first, into 32-bit words (16 symbols a word, across blocks), with the word's
  fade tag (OR of its symbols' tags) and quality (number of its symbols with
  the mismatch flag, saturated at 7). A new page is taken when a page fills.
* CLOSE writes a partial last word zero-padded, then the status word, and
  queues the burst for the sink.
* A channel may hold at most its quota in force of pages. This is the active
  set's quota, except from the issue of an APPLY marker to its retirement,
  when it is the larger of the old and the new set's quotas, because the old
  set's last items are still on their way to the output. An OPEN or a word that would
  take it past its quota drops the burst whole: its pages return to the free
  list, its later items are ignored, the drop is counted, and the channel's
  next queued status word carries the dropped flag. The flag survives applies.
* Queued bursts leave in close order, each whole and never interleaved with
  another. Pages return to the free list as they drain. The cycle in which a
  CLOSE reaches the output unit is not seen at the ports, so bursts of
  different channels whose closing symbols lie more than D_APPLY samples apart
  leave in the order of those symbols, and closer ones may leave in either
  order.
* An output queue of 8 words sits in front of the sink, counting the words
  of the pool read in flight. The drain reads words into it while it has
  room, and a page returns to the free list, and leaves the channel's held
  count, when its last word has been read. A stalled sink therefore still
  frees pages until the queue is full. The pages that the words beyond those
  8 hold stay charged to their channels, and decide which later bursts are
  dropped.
* An APPLY marker is retired and reported to control. It clears the channel's
  packing state and keeps its dropped flag.

The sink is live when ``m_axis_tready`` is high in at least 8,192 cycles of
any window of 32,768 cycles. With a live sink and an admitted
configuration no burst is ever dropped. The only coupling between channels that
remains is the drain order after a stall, which is close order.

Reset
-----

Reset marks every channel disabled and idle, empties every queue, and clears
status, counters and the sample counter. While reset is asserted PREADY is
low, s_axis samples are ignored, and ``m_axis_tvalid`` and ``irq`` are low.
No behaviour relies on RAM contents after reset. A channel's contexts are
cleared by the APPLY marker that enables it, except its deinterleaver half,
which is 0 from reset until the channel's first block completes.

Fixed-point bound
-----------------

The fixed-point receiver may need at most 0.3 dB more average Eb/N0 than the
floating-point receiver to reach a BER of 1e-3 on the same noise, under the
fading test conditions. The model's self-check compares the two at high SNR
symbol by symbol (the angle of d2 within 4 degrees of the floating-point d)
and the BER target measurement compares their curves.
