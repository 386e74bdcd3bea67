Fading test conditions
======================

The performance targets are measured on a simulated land mobile satellite
channel. We take its form from "An 8-DPSK TCM Modem for MSAT-X" (sections
Introduction and Modem Performance): a Rician channel with a direct to
scattered power ratio of 10 dB, log-normal shadowing of the direct component,
and a Doppler spread of 104 Hz at 2,400 symbols per second. The transmitter
and channel model in ``dv/model`` (package ``rdm_model``) generate every
stimulus from a seed, and the floating-point receiver of the same package gives
the reference results.

Channel
-------

Each burst gets its own channel realization. The complex gain applied to the
burst at the input sample rate is::

   g(t) = sqrt(K/(K+1))·s(t)·exp(jθ) + sqrt(1/(K+1))·h(t)

with K = 10 dB, a random constant phase θ, the shadowing amplitude s(t) and
the scattered process h(t). Both parts have unit mean power, so the mean power
of g is one and the average Eb/N0 includes fading and shadowing.

* Scattered part. h(t) has the Clarke (Jakes) spectrum with a maximum Doppler
  frequency f_D. It is a sum of 32 sinusoids per rail, with arrival angles
  spread over the quarter circle with a random offset and random phases, and
  it has no power beyond f_D.
* Doppler spread. f_D is 104 Hz at 2,400 sym/s and scales with the symbol
  rate, so the fading is the same per symbol at every rate: 208 Hz at 4,800
  and 416 Hz at 9,600 sym/s.
* Shadowing. The direct component is scaled by s = 10^(S/20), where S in dB
  is Gaussian with a standard deviation of 2 dB and a mean of −0.46 dB, so
  that the mean of s² is one. S is a first-order Gauss-Markov sequence at the
  symbol rate with correlation exp(−|Δk|/240) for a lag of Δk symbols, and it
  is held over each symbol. The log-normal form of the direct component
  follows Loo, "A statistical model for a land mobile satellite link".
  We could not confirm measured parameter values from a source, so the
  standard deviation and the correlation are our choice. The correlation of
  240 symbols is 100 ms at 2,400 sym/s (about 2 m at the 20 m/s that 104 Hz
  implies at L band) and is scaled with the symbol rate like the Doppler
  spread.
* Carrier offset. A fixed offset f_o, up to ±Rs/8, multiplies the burst by
  exp(j2π·f_o·t). The target runs use f_o = Rs/16.
* Timing. The first symbol of a burst is placed at a random fractional
  sample position, uniform over one symbol.
* Deep fades. A programmed fade multiplies the signal (not the noise) by
  10^(−depth/20) from a given burst symbol for a given number of symbols.

Noise and levels
----------------

Noise is white complex Gaussian at the input rate of 614.4 kS/s and is added
once to the sum of all channels. Its power per complex sample is set from the
channel under test::

   σ² = P·(614,400/Rs) / (2·Eb/N0)

where P is the channel's mean power per input sample. Two information bits are
carried per symbol, so Eb = Es/2. Other channels in the stream see the same
noise, which is weaker or stronger relative to them according to their level
and rate.

Each channel's level is its mean power per input sample against a full-scale
complex tone (amplitude 32,768). The target runs use −20 dBFS. The pulse is the
100% root-raised-cosine of unit energy, truncated at 8 symbols each side of its
peak. The sum is rounded to 16-bit I and Q with saturation.

Receiver set
------------

The targets are measured with this channel set. P0 is the nominal radiometer
level of the channel, (32,768·10^(L/20)·1.64676/4)² for a level of L dBFS,
which is the input amplitude times the chain gain of the mixer and CIC.

==========================  ===============================================
field                       value
==========================  ===============================================
DET_THR, FADE_THR           P0/4 and P0/8 (−6 dB and −9 dB)
sync word                   24 random symbols, threshold 10/16
postamble                   16 random symbols, threshold 10/16, W = 2
block                       R = 16, C = 8, 4 blocks a burst (MAX_BLOCKS = 4)
acquisition prefix          32 symbols
ACQ_STEP, N_TRACK           2 and 4
N_MAX, FADE_STEP            64 and 8
FADE_LIMIT                  200 symbols
coefficients                the generated set of the channel's rate
==========================  ===============================================

Targets and how they are measured
---------------------------------

The targets, as the requirements state them:

* BER at or below 0.001 at average Eb/N0 of 11 dB on a Rician channel with K
  of 10 dB and log-normal shadowing, at 9,600 symbols per second with Doppler
  spread scaled from 104 Hz at 2,400 symbols per second. The fixed-point RTL
  must stay within 0.3 dB of the floating-point model on the same noise.
* Preamble detection of at least 99% under those conditions, with false
  alarms at or below 1e-4 per symbol on noise alone.
* Decoded bits resume within 20 symbols after a 30 dB fade lasting 100
  symbols.

We measure them as follows.

* BER. At least 20,000 payload bits in bursts of 4 blocks, at 9,600 sym/s
  under the conditions above. A burst that is not detected counts every one
  of its bits as an error, and so do bits missing from a burst that ended
  early.
* Fixed against float. Both receivers run on the same input samples at
  9, 10, 11, 12 and 13 dB. The Eb/N0 at a BER of 1e-3 is interpolated on
  log10(BER) against dB for each, and the fixed-point value may be at most
  0.3 dB higher. At high SNR the two are also compared symbol by symbol, as
  the specification states in its section on the fixed-point bound.
* Preamble detection. The fraction of sent bursts for which the framer opens
  a burst within 12 symbols after the sent sync word ends, over at least 300
  bursts under the conditions above, so that 99% means no more than 3 misses.
* False alarms. Bursts opened on noise alone, at the noise power of the
  11 dB point and with the same set, divided by the number of symbols the
  timing recovery emits. At least 100,000 symbols are run.
* Fade recovery. A 30 dB fade of 100 symbols starts inside the payload of a
  burst at 11 dB Eb/N0 without fading. The burst must still end NORMAL, and
  every block sent entirely from 20 symbols after the fade's end must decode
  without error. Blocks that overlap the fade or those 20 symbols are not
  scored, because a block is decoded as one codeword.

Floating-point results
----------------------

The table below was run with a Doppler average of 16 symbols. With the
average of 64 symbols that the specification now states, the same command
gave at 9,600 sym/s and 11 dB: 72 errors in 20,160 bits (3.6e-3) on seed 1
and 108 in 20,160 (5.4e-3) on seed 2 under fading, and 0 in 20,160 in AWGN,
with every burst detected.

These were run with ``python3 -m rdm_model.ber`` (carrier offset Rs/16) and
the model's own tests. Missed bursts are included in the errors.

==========================================  ========  ========  ========  ==========
condition                                   bits      errors    BER       detected
==========================================  ========  ========  ========  ==========
AWGN, 11 dB, 2,400 sym/s, seed 1            20,160    0         0         20 of 20
AWGN, 11 dB, 4,800 sym/s, seed 1            20,160    0         0         20 of 20
AWGN, 11 dB, 9,600 sym/s, seed 1            20,160    0         0         20 of 20
fading, 11 dB, 2,400 sym/s, seed 1          20,160    146       7.2e-3    20 of 20
fading, 11 dB, 4,800 sym/s, seed 1          20,160    148       7.3e-3    20 of 20
fading, 11 dB, 9,600 sym/s, seed 1          20,160    161       8.0e-3    20 of 20
fading, 11 dB, 9,600 sym/s, seed 2          20,160    141       7.0e-3    20 of 20
fading, 11 dB, 9,600 sym/s, seed 3          302,400   5,663     1.9e-2    298 of 300
==========================================  ========  ========  ========  ==========

On noise alone at the 11 dB noise power, no burst was opened in 99,999
symbols at 9,600 sym/s or in 99,998 symbols at 2,400 sym/s, so the false
alarm rate is below 1e-5 per symbol. The fade recovery case passes in the
model's tests at 9,600 sym/s.

The floating-point receiver does not meet the BER target under these
conditions, and preamble detection (298 of 300) is only just above 99%. We
also ran the 9,600 sym/s case (two seeds, 20,160 bits in all) with parts of
the channel changed:

==============================================  ========
change                                          BER
==============================================  ========
none                                            1.1e-2
shadowing off (K = 10 dB and 416 Hz alone)      0
shadowing standard deviation 1 dB               1.7e-3
true carrier offset in place of the estimate    7.8e-3
==============================================  ========

The shadowing carries the loss. A dip lowers the SNR for hundreds of symbols,
so whole blocks fall below the SNR at which the code works, while erasures
stay rare (0.2% of payload symbols). The Doppler average adds to it. Its
16-symbol time constant leaves a phase error on every symbol, and in AWGN at
8 dB the BER was 1.6e-2 with the estimate and 1.2e-3 with the true offset.
Because the shadowing values are our choice, the result depends on them as
much as on the receiver.
