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
  under the conditions above, counted over the bursts that were detected. A
  wrong bit counts as an error, and so does a bit missing from a detected
  burst that ended early. A missed burst is scored by the detection target
  and is not counted again as bit errors, because the two targets would then
  measure the same loss twice. The BER with the bits of missed bursts
  counted as errors is given beside it.
* Detection. Sent and delivered bursts of a channel are taken in time order,
  and a delivered burst belongs to the earliest sent burst after the last
  match with which at least 3/4 of the bits they both carry agree. The
  output does not show the symbol at which a burst opened, but a burst opened
  at the wrong symbol decodes to about half of its bits wrong, so the match
  also checks the opening. A delivered burst without payload bits matches
  nothing. The detection rate is the fraction of sent bursts with a match,
  over at least 300 bursts, so that 99% means no more than 3 misses.
* Fixed against float. Both receivers run on the same input samples at
  11, 12, 13 and 14 dB. The Eb/N0 at a BER of 1e-3 is interpolated on
  log10(BER) against dB for each, and the fixed-point value may be at most
  0.3 dB higher. At high SNR the two are also compared symbol by symbol, as
  the specification states in its section on the fixed-point bound.
* False alarms. Bursts opened on noise alone, at the noise power of the
  11 dB point and with the same set, divided by the number of symbols the
  timing recovery emits. At least 100,000 symbols are run.
* Fade recovery. A 30 dB fade of 100 symbols starts inside the payload of a
  burst at 11 dB Eb/N0 without fading. The burst must still end NORMAL, and
  every block sent entirely from 20 symbols after the fade's end must decode
  without error. Blocks that overlap the fade or those 20 symbols are not
  scored, because a block is decoded as one codeword.

The scoring is ``score(sent, delivered)`` of ``rdm_model.ber``, which takes
the payload bits of each sent and each delivered burst of a channel in time
order. The same module runs both receivers on one set of input samples::

   PYTHONPATH=dv/model python3 -m rdm_model.ber --fading --receiver both \
       --seed S --bits B --ebn0 11 12 13 14

The seed S sets the sync word, the postamble and the stimulus, and B is the
least number of payload bits per point. ``--histogram`` adds the soft-value
histogram, and ``--true-offset``, ``--true-timing`` and ``--true-level``
replace an estimate of the floating-point receiver by the truth. Every figure
below was measured with this command at 9,600 sym/s, 11 dB and a carrier
offset of Rs/16 under fading unless the text says otherwise. A "10-seed" figure
is the sum over seeds 1 to 10 at B = 20,000 (20 bursts of 1,008 bits each).

Where the loss is
-----------------

To find where the floating-point receiver loses, we replaced one estimate at
a time by the truth on the same ten seeds:

* true carrier offset: phi is π·f_o/Rs on every symbol, in place of the angle
  of the Doppler average Z.
* true symbol timing: inside each burst, and 4 symbols either side of it,
  the next symbol centre is the true one nearest to the loop's choice, so
  the loop only decides between bursts.
* true level: the normalization uses the exponent of the nominal level P0
  on every symbol, so the soft values keep the amplitude of the fading.

The first column was measured with the normalization that the specification
had then, the level exponent of each symbol from the radiometer, whose time
constant is 4 symbols. The second was measured with the slow level of the
current specification (see below), with the same command.

========================================  ======================  ======================
floating-point receiver, 10 seeds         level of each symbol    slow level (current)
========================================  ======================  ======================
every estimate as specified               6.8e-3 (198 of 200)     4.9e-3 (198 of 200)
true carrier offset                       5.2e-3 (199 of 200)     3.9e-3 (199 of 200)
true symbol timing                        6.3e-3 (198 of 200)     4.9e-3 (198 of 200)
true level                                4.1e-3 (197 of 200)     4.1e-3 (197 of 200)
all three true                            3.1e-3 (197 of 200)     3.1e-3 (197 of 200)
========================================  ======================  ======================

Each entry is the BER over the detected bursts, with the bursts detected in
parentheses. The level was the largest loss, then the carrier offset, and
timing was the smallest. With all three true the BER is still far above
1e-3, so the rest lies in the structure of the receiver (pseudo-matched
filter and differential detection) under this channel, mostly in the
shadowing dips. Note that the true level also sets the scale of the sync
correlation, which changed which bursts were detected.

Soft-symbol scaling
-------------------

The correlation metric of the decoder weights each symbol by its amplitude.
A normalization by a level that follows the Rician fading (4 symbols) removes
that weighting, and its power-of-two steps also weight symbols 2:1 at random
in a steady signal. We compared these rules on the same ten seeds:

====================================================  ==========  ==========
normalization of d in tracking mode                   float BER   fixed BER
====================================================  ==========  ==========
level exponent of each symbol, clamp of each rail     6.8e-3      6.6e-3
exponent held from the last acquisition symbol,       4.5e-3      5.5e-3
clamp of each rail
held exponent, shift limiter                          4.5e-3      5.0e-3
slow average of the exponent, shift limiter           4.9e-3      5.1e-3
(specified)
====================================================  ==========  ==========

The first three rows were measured on the models of their time and cannot be
repeated from this tree. Ten seeds hold only a few dozen failed blocks, so
differences of 10% are within the spread. The 600 bursts of the fixed against
float measurement below give firmer figures:

* At 11 dB the level of each symbol gave 6.9e-3 (float) and 7.1e-3 (fixed),
  with 596 bursts detected, against 5.0e-3 and 5.3e-3 with the slow level.
* The held exponent (with the shift limiter) reached a BER of 1e-3 at
  12.67 dB in the floating-point receiver and at 13.07 dB in the bit-exact
  one, 0.40 dB apart and outside the bound. In a shadowing dip of 8 dB the
  held scale leaves soft values of 2 to 6 counts, and their rounding costs
  the blocks that fail.

The slow average (32-symbol time constant) follows the shadowing but not the
Rician fading, which keeps the soft values in range, and it is the rule of
the specification. It gives up about 0.1 dB of the floating-point result of
the held exponent and gains 0.26 dB in the bit-exact receiver.

The clamp of each rail turns a strong symbol towards a diagonal, while the
shift limiter scales both rails alike. The table gives the soft rail
magnitudes that reach the deinterleaver from tracking-mode symbols in the
bit-exact receiver, on the same ten seeds, in percent:

=====================  =====  =====  =====  =====  =====  =====  =====  =====  =====
rail magnitude         0-7    8-15   16-23  24-31  32-39  40-47  48-55  56-62  63
=====================  =====  =====  =====  =====  =====  =====  =====  =====  =====
level of each symbol   27.0   26.5   28.4   13.4   4.0    0.6    0.0    0.0    0.0
held exponent, clamp   32.3   23.7   16.6   10.1   6.0    3.7    2.3    1.4    4.0
slow level, limiter    29.8   24.0   20.4   12.7   7.4    3.4    1.6    0.7    0.1
=====================  =====  =====  =====  =====  =====  =====  =====  =====  =====

A second change was tried on the floating-point receiver with the held
exponent: a Doppler average of 128 symbols (``>>> 7``) in place of 64. It gave
4.3e-3 against 4.5e-3 on the ten seeds, within the spread, and was not
adopted.

Fixed against float
-------------------

Both receivers ran on the same samples, seeds 1 to 6 with 100 bursts each
(``--bits 100000``), so each point holds about 600,000 payload bits:

==========  ==============  ==========  ==========  ===================  ===================
Eb/N0 (dB)  detected        float BER   fixed BER   float, with missed   fixed, with missed
==========  ==============  ==========  ==========  ===================  ===================
11          596 of 600      5.03e-3     5.29e-3     1.17e-2              1.19e-2
12          596 of 600      2.06e-3     2.15e-3     8.7e-3               8.8e-3
13          597 of 600      8.2e-4      8.3e-4      5.8e-3               5.8e-3
14          596 of 600      5.4e-4      4.9e-4      7.2e-3               7.2e-3
==========  ==============  ==========  ==========  ===================  ===================

Both receivers detected the same number of bursts at every point. The BER of
1e-3 is reached at 12.79 dB by the floating-point receiver and at 12.81 dB by
the bit-exact one, so the fixed-point loss is 0.02 dB against the bound of
0.3 dB. The number of missed bursts does not fall with Eb/N0, and with them
counted as errors the BER stays between 6e-3 and 1.2e-2.

The table was measured before the sync search was limited to the symbols
after the last close (specification, Correlation). We measured the 11 dB
row again with that rule and it did not change in either receiver, and
neither did the ten seeds at 11 dB (198 of 200 detected, 4.91e-3 float and
5.07e-3 fixed) or the false alarms. The rows from 12 to 14 dB were not
measured again.

Missed bursts
-------------

The bursts missed in the 600-burst set are lost to the channel. In each the
sync word lies in a dip of the fading, and at the symbol where a detected
burst would have opened the correlation stays below the threshold of 10/16 or
the symbol's ``present`` is low. At 11 dB both receivers miss the same bursts,
and the symbols around that one show the correlation peaking there, so the
framer looks at the right symbol and finds too little of the word.
``--misses`` adds these lines to the run of the bit-exact receiver, and we
ran it at 11 and 14 dB:

==========  =====  =====  ============================  ==============  =======  =======
Eb/N0 (dB)  seed   burst  sync word gain, mean (dB)     lowest symbol   16·C/A   present
==========  =====  =====  ============================  ==============  =======  =======
11          2      6      −2.9                          −15.3 dB        7.9      high
11          2      25     −9.5                          −14.0 dB        8.0      low
11          3      30     −7.3                          −16.3 dB        8.6      high
11          4      3      −8.0                          −15.8 dB        7.0      high
14          1      84     −4.0                          −24.8 dB        12.1     low
14          2      6      −2.9                          −15.3 dB        9.8      high
14          2      25     −9.5                          −14.0 dB        10.0     low
14          4      3      −8.0                          −15.8 dB        9.0      high
==========  =====  =====  ============================  ==============  =======  =======

The same dips cost three of the bursts at both points, which is why the
count does not fall with Eb/N0. A lower threshold or a looser power gate
would trade these misses for false alarms, and the channel and the receiver
set are fixed by these conditions, so we leave them. The detection target
allows 6 misses in 600 bursts. The points at 12 and 13 dB were not analysed.

Status against the targets
--------------------------

* BER. Not met. With the receiver as specified the BER at 11 dB is 5.0e-3
  in the floating-point receiver and 5.3e-3 in the bit-exact one, and
  1e-3 is reached about 1.8 dB higher.
* Fixed against float. Met in the models (0.02 dB). The design is measured
  by the top-level harness.
* Preamble detection. 596 of 600 bursts at 11 dB (99.3%).
* False alarms. No burst opened in 99,999 symbols of noise at the 11 dB
  noise power, in the floating-point receiver (``--noise-only 100000``).
* AWGN. Seed 1 at 11 dB gave no error in 20,160 bits in either receiver,
  and at 8 dB 27 errors (float) and 42 (fixed).
* Fade recovery. The floating-point receiver passes the model's test of it
  at 9,600 sym/s.

The design is measured by ``make targets`` (one target each: ``target-ber``,
``target-fixed``, ``target-detect``, ``target-false-alarm`` and
``target-fade``). These run the top-level harness on the large build with six
channels of the receiver set 100 kHz apart, seed 1, and score the design's
bursts with the same ``score()``. The fixed-point comparison there runs the
design and the floating-point receiver on the same samples from 9 to 15 dB,
with 24,192 bits a point, which places the BER of 1e-3 to about ±0.3 dB. The
README gives the figures.
