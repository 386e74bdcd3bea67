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
replace an estimate of the floating-point receiver by the truth.
``--second-pass L`` also decodes every block by the decoder's second pass with
span L (several spans may be given), ``--coherent`` also decodes it with
coherent soft symbols from the true channel, and ``--breakdown`` prints where
the errors of each decoding are. Every figure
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

Decoder second pass
-------------------

A decision-aided second pass was proposed for the decoder. Pass 1 decodes d
as today. A re-detection then strips pass 1's decoded points from y′ (the
pseudo-matched filter output turned back by the running Doppler phase ψ),
averages the result over L symbols either side of each differential product
and hands the new soft symbols u to pass 2, which is delivered. The
floating-point receiver runs it as proposed (``redetect()`` in
``float_rx.py``). The soft symbol u is divided by the product of the two
neighbour counts, so that a nominal u has the magnitude of d, and a symbol
with no usable neighbour on one side keeps d. Every block of a point is
decoded by pass 1, by pass 2 for each span and coherently, all on the same
framing, so the decodings differ only in their soft symbols.

The test ``test_second_pass.py`` checks that u does not depend on pass 1's
decision at its own symbol. One wrong decision (2 sent, 3 decided) is planted
in a noise-free block, and u at that symbol must have the sent angle for L = 1
to 3. The same test shows that the earlier estimate, with z summed over i−2,
i−1, i+1 and i+2 against a reference at i−1, puts u at 120.4° and decodes the
wrong point.

Coherent bound
~~~~~~~~~~~~~~

``--coherent`` gives the decoder the soft symbol y·conj(y°)·e^(jπm/4) on every
payload symbol, where y° is the pseudo-matched filter output of the
noise-free input at the same symbol centre and Doppler estimate, and m is the
sent differential symbol. This is coherent detection with the true complex
gain of each symbol and a correct reference symbol, which is the limit that a
decision-aided pass approaches with correct decisions and an exact channel
estimate. Its soft symbol carries the noise of one symbol, where d carries
the noise of two.

Where the errors are
~~~~~~~~~~~~~~~~~~~~

``--breakdown`` sorts the sent bursts of a point by how their delivered burst
ended, or why they were missed, and an opening is compared with the true last
symbol of the sync word. Each block of a NORMAL burst is scored with the mean
shadowing S over its 128 symbols, as the channel model applied it. For pass 1,
the receiver as specified:

==============================================  =========  =========  ==========  ==========
pass 1                                          10 seeds   10 seeds   600 bursts  600 bursts
                                                11 dB      14 dB      11 dB       14 dB
==============================================  =========  =========  ==========  ==========
bursts sent                                     200        200        600         600
NORMAL bursts, bit errors in them               198, 980   199, 59    594, 3,021  595, 322
ended early, bits missing from them             none       none       2, 0        1, 0
opened at a wrong symbol                        0          0          0           0
missed, never opened                            2          1          4           4
failing blocks of NORMAL bursts                 69 of 792  9 of 796   217 of      25 of
                                                                      2,376       2,380
mean shadowing of all blocks (dB)               −0.29      −0.30      −0.40       −0.41
mean shadowing of failing blocks (dB)           −3.01      −4.14      −2.93       −4.30
blocks below −3 dB, share of all blocks         7.2%       7.3%       6.6%        6.7%
blocks below −3 dB, share of failing blocks     48%        100%       44%         84%
share of bit errors in blocks below −3 dB       60%        100%       60%         94%
==============================================  =========  =========  ==========  ==========

Every bit error lies in a NORMAL burst. The bursts that ended early ended
NO_POSTAMBLE after all four blocks and delivered every bit correctly, no burst
was opened at a wrong symbol, and no burst ended LOST or TRUNCATED. The
bursts that were missed were never opened, since no burst opened within 4
symbols of them, and their number (3 or 4 of 600) does not fall with Eb/N0.
So there is no
cheaper cause of the bit errors to remove first. The errors are decoding
errors, and they gather in the shadowing dips. Blocks whose mean shadowing is
below −3 dB are about 7% of all blocks but hold 60% of the bit errors at
11 dB and 94% at 14 dB. The missed bursts are the only loss outside the
decoder, and they make the whole difference between the two BER columns
below.

The missed bursts are also shadowing dips. At 11 dB on the 600 bursts the
sync word of every one of the 4 had a mean shadowing below −3 dB (−5.5 dB on
average), against 61 of the 600 sent bursts.

Results
~~~~~~~

The command was the one above with ``--second-pass 1 2 3 --coherent
--breakdown``, on the 600 bursts (seeds 1 to 6 at B = 100,000) and on the ten
seeds. BER over the detected bursts, 600 bursts:

==========  ==========  ==========  ==========  ==========  ==========
Eb/N0 (dB)  pass 1      pass 2      pass 2      pass 2      coherent
                        L = 1       L = 2       L = 3
==========  ==========  ==========  ==========  ==========  ==========
11          5.03e-3     7.74e-3     2.17e-2     4.95e-2     1.08e-4
12          2.06e-3     3.16e-3     1.18e-2     3.25e-2     5.8e-5
13          8.2e-4      1.80e-3     6.40e-3     2.20e-2     5.8e-5
14          5.4e-4      1.10e-3     4.16e-3     1.44e-2     7.8e-5
1e-3 at     12.79 dB    above 14    above 14    above 14    below 11
==========  ==========  ==========  ==========  ==========  ==========

The same with the bits of missed bursts counted as errors:

==========  ==========  ==========  ==========  ==========  ==========
Eb/N0 (dB)  pass 1      pass 2      pass 2      pass 2      coherent
                        L = 1       L = 2       L = 3
==========  ==========  ==========  ==========  ==========  ==========
11          1.17e-2     1.44e-2     2.82e-2     5.90e-2     6.77e-3
12          8.7e-3      9.81e-3     1.84e-2     4.05e-2     6.72e-3
13          5.8e-3      6.79e-3     1.14e-2     2.85e-2     5.06e-3
14          7.2e-3      7.76e-3     1.08e-2     2.10e-2     6.74e-3
==========  ==========  ==========  ==========  ==========  ==========

Every decoding detected 596, 596, 597 and 596 of 600 bursts, except pass 2
with L = 3 (594, 595, 596 and 596), which decoded some bursts so badly that
fewer than 3/4 of their bits matched. The ten seeds agree:

==========  ==========  ==========  ==========  ==========  ==========
Eb/N0 (dB)  pass 1      pass 2      pass 2      pass 2      coherent
                        L = 1       L = 2       L = 3
==========  ==========  ==========  ==========  ==========  ==========
11          4.91e-3     6.20e-3     1.93e-2     4.44e-2     9.5e-5
12          1.64e-3     2.25e-3     9.66e-3     2.91e-2     1.5e-5
13          7.9e-4      1.10e-3     5.05e-3     1.88e-2     1.5e-5
14          2.9e-4      6.0e-4      2.56e-3     1.19e-2     0
1e-3 at     12.68 dB    13.16 dB    above 14    above 14    below 11
==========  ==========  ==========  ==========  ==========  ==========

With the bits of missed bursts counted, the ten seeds give 1.49e-2 (pass 1),
1.61e-2, 2.91e-2 and 5.40e-2 (L = 1 to 3) and 1.01e-2 (coherent) at 11 dB,
from 198 of 200 bursts.

The second pass loses at every span. At L = 1 it reaches 1e-3 about 0.5 dB
later than pass 1 on the ten seeds and not by 14 dB on the 600 bursts, and
wider spans lose more. We therefore do not build it. The coherent bound,
about 1e-4 at 11 dB, shows that detection and not the code or the framing
holds the loss, so a better detector remains the way to the target.

Why the second pass loses
~~~~~~~~~~~~~~~~~~~~~~~~~

Two diagnostics isolate the causes on the ten seeds. ``--true-offset`` gives
the receiver the true carrier offset, and with ``--coherent`` the second pass
is also run from the sent points in place of pass 1's decisions (the rows
"sent points"). BER over the detected bursts at 11 dB, and the Eb/N0 at
1e-3:

==============================  ==========  ==========  ==========  ==========
10 seeds                        pass 1      pass 2      pass 2      pass 2
                                            L = 1       L = 2       L = 3
==============================  ==========  ==========  ==========  ==========
estimated offset                4.91e-3     6.20e-3     1.93e-2     4.44e-2
                                12.68 dB    13.16 dB    above 14    above 14
estimated offset, sent points               3.14e-3     1.57e-2     4.31e-2
                                            12.89 dB    above 14    above 14
true offset                     3.92e-3     3.83e-3     5.79e-3     8.25e-3
                                12.25 dB    12.14 dB    12.77 dB    above 14
true offset, sent points                    3.3e-4      8.1e-4      1.60e-3
                                            below 11    below 11    floor
==============================  ==========  ==========  ==========  ==========

The "floor" entry stays between 1.2e-3 and 1.6e-3 from 11 to 14 dB, and L = 2
with sent points stays near 4e-4 from 12 to 14 dB. We read three causes from
the table:

* The Doppler estimate. ψ accumulates −2φ on every symbol, so y′ turns by
  twice the sum of the estimate's errors, and F and P, about L + 1 symbols
  apart, differ by L + 1 times the error that one product d sees. Even with
  the sent points, the second pass with the estimated offset reaches 1e-3
  later than pass 1. The 64-symbol Doppler average is good enough for d but not for
  a reference spread over several symbols.
* Pass 1's decisions. With the true offset, the sent points would bring L = 1
  to 3.3e-4 at 11 dB, but pass 1's own decisions gain only 0.1 dB. Pass 2 is
  needed exactly in the blocks where pass 1 failed, and there pass 1's wrong
  points turn the reference of the 2L + 2 neighbours of each wrong symbol,
  which spreads over the block through the interleaver.
* The Doppler spread. With both helps, the result worsens from L = 1 to L = 3
  and L = 3 floors, because the scattered part of the channel changes over
  the 2L + 2 symbols of an average (f_D·T = 0.043).

The same holds without fading. On AWGN (seed 1, the command without
``--fading``), pass 1 has 27 errors in 20,160 bits at 8 dB and none at 9 dB,
while pass 2 has 197 and 48 at L = 1 and 634 and 322 at L = 2. With
``--true-offset`` at 8 dB the three decodings are even (19, 21 and 19
errors), so with an exact offset the second pass neither gains nor loses
there, and the loss above comes from the Doppler estimate.

A second pass could only approach the bound with a reference that does not
integrate the Doppler estimate, for example a frequency estimate of its own
from the data-stripped z of the block, and with pass 1's errors kept out of
the reference. Neither was measured.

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
  1e-3 is reached about 1.8 dB higher. The proposed second pass of the decoder
  loses against pass 1 at every span and is not built (see Decoder second
  pass).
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

Random-access demodulator
-------------------------

The random-access figures are measured on the floating-point RA receiver
(``rdm_model.ra.float_rx``), which resolves one frame on its own from the
stored samples, as the bit-exact model and the design do. Its stimulus is
built directly in the stored domain (``rdm_model.ra.traffic``). Each replica
is the 100% root-raised-cosine pulse of unit energy at 4 samples a symbol,
truncated at 8 symbols each side of its peak, placed at the replica's timing,
carrier offset and phase. The noise is white complex Gaussian with unit power
per stored sample, so N0 = 1, a burst's Es/N0 is its amplitude squared and
Eb/N0 is Es/N0 − 3.01 dB. The channelizer is not in this path, so the figures
are those of an ideal stored frame.

Bursts are drawn as follows.

* The first symbol's pulse peak lies G + δ symbols after the slot start, with
  δ uniform over ±G.
* The carrier offset is uniform over ±Rs/8. Each replica has its own uniform
  carrier phase.
* A frame carries a Poisson number of bursts with a mean of the load times
  N_S. The replica slots of a burst are drawn uniformly without replacement.
* Under fading, each terminal gets one gain process over the whole frame from
  the conditions at the head of this document, drawn at 4 samples a symbol,
  so both replicas see the same process at their own times. At 9,600 sym/s
  f_D·T is 0.043. The gain has unit mean power, so Es/N0 is a mean over the
  fading.

Configuration
~~~~~~~~~~~~~

Every run uses this configuration. The residual and two-burst runs send one
replica, the throughput and noise runs two.

==========================  ===============================================
field                       value
==========================  ===============================================
rate                        9,600 sym/s
N_S, L_S                    16 slots of 128 symbols
G                           4 symbols
sync word                   32 symbols, q = 30321111221333222331213222131102
                            (first symbol leftmost)
R, C                        8 and 10, so P = 156 bits and 124 user bits
detect threshold            0.70
I_MAX                       4 passes
s                           7 on AWGN (one segment over the payload), 3 under
                            fading
re-estimation               2 passes over whole 8-symbol payload segments,
                            offset from segments 1 apart, then from the
                            largest power of two up to J/2 (4 of J = 10)
pulse of DET, DEM and CAN   the same RRC truncated at ±4 symbols (33 taps)
==========================  ===============================================

The threshold was set from noise alone. On the 32,000 slots of run M9 the
false candidates were 9.0e-3 a slot at a threshold of 0.60, 1.6e-3 at 0.65
and 2.8e-4 at 0.70. We chose 0.70 to keep them well below their target.

Measurement
~~~~~~~~~~~

* Residual. One burst alone in a frame, in a random slot. The receiver runs
  on the noisy frame. The waves it regenerates are subtracted from the
  noiseless copy of the same frame, so the residual holds the estimation
  error and not the noise. Residual and burst power are summed over the
  burst's span, from 4 symbols before its first symbol's peak to 4 symbols
  after its last, and their ratio is taken per burst. We give the mean of
  the ratios and their 99th percentile. A burst that fails its CRC is not
  cancelled and is left out, and the count says how many were kept.
* Two bursts in one slot. Every slot of a frame holds two bursts, the
  stronger 15 dB above the weaker, with the weaker at Eb/N0 = 14 dB. Timing
  and offset are drawn independently over their ranges. In the close case
  the weaker burst's δ and offset lie within 0.25 symbol and 0.03·Rs of the
  stronger one's (clipped to their ranges). A slot counts when both bursts
  are delivered.
* Throughput. Distinct bursts delivered per slot, a burst counting once
  whichever replica delivered it. Both receivers run on the same frames,
  and the receiver with perfect cancellation subtracts the noiseless
  replicas of each burst it accepts. Bursts have equal mean power at
  Eb/N0 = 14 dB.
* Noise alone. Frames of noise at the same N0, every slot visited once.
  False candidates are DET's candidates, false deliveries the bursts that
  pass CRC and header.

Every command runs from the top of the tree with ``PYTHONPATH=dv/model``,
and ``--jobs 3`` spreads the frames over three processes without changing
the result:

====  ==================================================================================
run   command (``python3 -m rdm_model.ra.measure ...``)
====  ==================================================================================
M1    ``residual --seed 1 --bursts 300 --channel awgn --esn0 30``
M2    ``residual --seed 1 --bursts 300 --channel fading --esn0 20``
M3    ``residual --seed 1 --bursts 300 --channel fading --esn0 20 --sync-gain``
M4    ``collision --seed 1 --frames 20``
M5    ``collision --seed 1 --frames 20 --close``
M6    ``throughput --seed 1 --frames 200 --load L --channel awgn``
M7    ``throughput --seed 1 --frames 200 --load L --channel fading``
M8    ``throughput --seed 1 --frames 200 --load L --channel fading --sync-gain``
M9    ``noise --seed 1 --frames 2000``
====  ==================================================================================

Results
~~~~~~~

==========================================  ============  ==================================  ======  ====
figure                                      target        result                              status  run
==========================================  ============  ==================================  ======  ====
residual, AWGN, Es/N0 = 30 dB               ≤ −30 dB      mean −37.1 dB, 99th percentile      met     M1
                                                          −32.6 dB (300 of 300 bursts)
residual, fading, Es/N0 = 20 dB, s = 3      ≤ −15 dB      mean −11.7 dB, 99th percentile      missed  M2
                                                          −6.6 dB (300 of 300 bursts)
same, sync word in its own segments         ≤ −15 dB      mean −19.1 dB, 99th percentile      see     M3
                                                          −14.8 dB                            below
two bursts in one slot, 15 dB apart         ≥ 99%         319 of 320 slots (99.7%)            met     M4
same, within 0.25 symbol and 0.03·Rs        ≥ 99%         320 of 320 slots (100%)             met     M5
throughput ratio, AWGN, load 0.3            ≥ 90%         0.2694 against 0.2700, 99.8%        met     M6
throughput ratio, AWGN, load 0.5            ≥ 90%         0.3991 against 0.3991, 100.0%       met     M6
throughput ratio, AWGN, load 0.7            ≥ 90%         0.4394 against 0.4397, 99.9%        met     M6
throughput ratio, fading, load 0.3          ≥ 90%         0.2587 against 0.2709, 95.5%        met     M7
throughput ratio, fading, load 0.5          ≥ 90%         0.3469 against 0.3953, 87.7%        missed  M7
throughput ratio, fading, load 0.7          ≥ 90%         0.3578 against 0.4366, 82.0%        missed  M7
false candidates, noise alone               ≤ 1e-2/slot   9 in 32,000 slots, 2.8e-4           met     M9
false deliveries, noise alone               ≤ 1e-5/slot   none in 32,000 slots                not     M9
                                                                                              shown
==========================================  ============  ==================================  ======  ====

Throughput is given as distinct bursts delivered per slot by the receiver
and by the receiver with perfect cancellation. The draws sent 931, 1,542
and 2,178 bursts in the 3,200 slots of the loads 0.3, 0.5 and 0.7. Neither
receiver delivered a burst that was not sent. On AWGN with equal power two
bursts that share both their slots cannot be resolved by either receiver,
which is why the two figures nearly agree there.

None in 32,000 slots bounds the false deliveries only to about 1e-4 a slot,
so the run cannot show the target of 1e-5. Each false candidate must also
pass the CRC (2^-16) and the header check (about 0.03 for random bits with
two replicas in 16 slots), so at 2.8e-4 candidates a slot we expect about
1e-10 false deliveries a slot. That figure is a calculation, not a
measurement.

The fixed-point target (within 0.3 dB of floating point at a packet error
rate of 1e-2) and the worst-case load target belong to the bit-exact model
and the design, and were not run here. The fixed-point target is measured on
the design under Figures on the design below.

Re-estimation
~~~~~~~~~~~~~

CAN re-estimates timing and offset in two passes over the means T_j of the
whole 8-symbol payload segments, with the known symbols removed, taken at the
symbol instants and a quarter symbol early (E_j) and late (L_j). The timing
step is Re Σ conj(T_j)·(L_j − E_j) over the summed power of the T_j,
divided by the early-late slope of a unit symbol (−2.2128 a symbol of timing
error) and limited to a quarter symbol. The offset step is the angle of Σ T_j·conj(T_(j−D)) over
2π·8·D, with D = 1 in the first pass and, in the second, D the largest power
of two not above J/2, where J is the number of whole segments. The first
pass keeps the step unambiguous for the detector's offset error, and the
second measures the slope over up to half the payload with every segment.
The power of two turns the division by 8·D into a shift in the design. At
J = 10 it gives D = 4. With D = J/2 = 5 run M4 delivered all 320 slots, and
with D = 4 it delivers 319, still above the target.

A variant whose second pass takes adjacent segments of 2^min(s, 5, log2 N − 1)
symbols (``--adjacent``, two segments of 32 symbols here) misses the
two-burst target. It delivers both bursts in 315 of 320 slots (98.4%) and in
the close case in 307 of 320 (95.9%), where the rule above delivers 319 and
320 (``collision --seed 1 --frames 20 --adjacent``, with and without
``--close``). Its offset step rests on one product of two segment means, so
the weaker burst enters it with little averaging, and the phase error it
leaves across the stronger burst is enough to lose the weaker one.

Residual under fading
~~~~~~~~~~~~~~~~~~~~~

The receiver as planned holds the first payload segment's gain over the sync
word. Under fading the channel moves during the 32 symbols of the word, and
of the mean residual of −11.7 dB, −12.4 dB lies up to the end of the sync
word and −20.4 dB after it. Timing and offset are not the cause (0.0062
symbol rms of timing error).

We tried two changes of the segment rule. Extrapolating the first two
segment gains linearly back over the sync word, a change that was not kept
in the model, made the mean residual worse (−3.1 dB on 150 bursts). Giving the
sync word gain segments of its own, 2^s symbols from its first symbol
(``--sync-gain``), brings the mean to −19.1 dB (run M3), which meets the
target as a mean, while the 99th percentile is −14.8 dB. That rule puts the
sync word back into the estimate, which the plan removed for the two-burst
case with nearly equal timing. With it the close case of run M5 falls from
100% to 81.3% (``collision --seed 1 --frames 20 --close --sync-gain``), so
we keep the planned rule in the receiver and report the target as missed.
Giving the sync word its own segments only when 2^s is shorter than the word
would leave run M5 as it is, because that run uses s = 7, but it changes the
plan and is left to its owners.

Throughput under fading
~~~~~~~~~~~~~~~~~~~~~~~

The loss under fading comes from the twin's cancellation. The twin's gain
track is estimated from 8-symbol segments in a slot where another burst of
about the same power is still present, and what it leaves behind stops that
other burst from decoding. Two diagnostic runs at load 0.7 take one replica
from the true channel and estimate the other (``--true-replica own`` and
``--true-replica twin`` added to run M7). The other rows add
``--sync-gain``, ``--twin-segment 5`` and ``--passes 8``, and each ratio is
taken against the perfect receiver of its own run.

==========================================  ==========  ===============
receiver, fading, load 0.7, 200 frames      throughput  ratio
==========================================  ==========  ===============
as planned                                  0.3578      82.0%
own replica from the true channel           0.3591      82.2%
twin replica from the true channel          0.4350      99.6%
sync word in its own segments               0.3638      83.3%
twin gain track with s = 5                  0.3497      80.1%
I_MAX = 8                                   0.3578      81.9%
perfect cancellation                        0.4366      100%
==========================================  ==========  ===============

With the sync word in its own segments the loads 0.3 and 0.5 give 96.3% and
89.1% (run M8). No change of segments or passes within the plan reached 90%
at loads 0.5 and 0.7, so these two points are missed. Longer twin segments
lose more than they gain because the channel moves, and more passes find
nothing new because each replica is cancelled at most once and the twin's
error stays in the slot.

Figures on the design
~~~~~~~~~~~~~~~~~~~~~

These figures are measured on rdm_ra_top itself, the large build in Verilator
through the top-level harness, with the floating-point receiver run on the
same draws. ``dv/ra_top/targets.py`` writes the cases, runs them and computes
the figures, and ``dv/ra_top/targets.mk`` gives one make target per figure.
They run outside CI and write their figures to
``build/results/ra_targets/<target>.txt``.

Each case uses the four carriers of the build at the same time, at −150,
−50, 50 and 150 kHz, each at 9,600 sym/s with the configuration above (the
detect threshold of 0.70 is DET_THR = 179) and a level of −24 dBFS. The
input stream is synthesized from the bursts of ``rdm_model.ra.traffic``, so
the channelizer and the 12-bit frame store are in the path. A case holds the
frame that the enabling commit drops and then four frames per carrier, two
for the residual and six for noise alone.

* The harness compares every packet and every counter of the design with the
  bit-exact model. A case that differs is reported as a mismatch and still
  counted, but none did.
* The figures of the design are taken from its own packets, whose payloads
  are compared with the bursts that were sent, and the false candidates from
  its CANDIDATES counter.
* The floating-point receiver runs on the stored frame that the bit-exact
  collector gives for the same input, which is what the design stores, so
  both see the same noise. For perfect cancellation each burst is also sent
  alone without noise through the same channelizer and collector, and its
  stored replicas are what the perfect receiver subtracts.
* The samples are strobed faster than real time. The spacing is the
  channelizer's minimum of 20 cycles, or 1.25 times the worst-case step
  cycles of the slot visits that the bit-exact model makes, summed over the
  four carriers and spread over a frame, whichever is larger.
* The measurement build leaves out the bound checkers and assertions, which
  makes it about 2.6 times faster. The CI smoke below runs with them.

The residual is read from the design's frame store. A bound module
(``dv/ra_top/rdm_ra_bank_dump.sv``) writes the words of every SRAM model when
the run ends, and the last two frames of each carrier are then still in its
two banks after SIC. The noise is removed by subtracting the difference of
the noisy and the noiseless stored frame, both from the bit-exact collector,
so the residual holds the estimation error alone as in run M1. The bursts are
placed in every other slot so that no two spans meet, and residual and power
are summed over the same span as in run M1. Every bank read back was equal
to the bit-exact model's bank after SIC.

The lone bursts for the fixed-point target fill every slot of the frame, one
replica each. The packet error rate is interpolated linearly in log(PER)
between the two Eb/N0 points around 1e-2, for the design and for the
floating-point receiver on the same frames, and the gap is their difference.
Because both receivers start from the same stored frame, the gap covers the
fixed point of the SIC engine and not that of the channelizer and the 12-bit
store, which the demodulator's own fixed-point target covers.

Each make target takes about 40 minutes at two jobs. The measurement build
runs about 190,000 cycles a second alone, and 69,000 to 111,000 with two runs
on the shared machine, which is what the sizes assume. ``RA_TARGET_SCALE``
scales the number of cases of each condition, and two of the runs below were
made at a smaller scale to save time.

Every harness run of the figures below was equal to the bit-exact model,
packets and counters alike, and no stored sample saturated.

==========================================  =============  =====================================  ==========  ===============================================
figure                                      target         result on the design                   status      make target and sample
==========================================  =============  =====================================  ==========  ===============================================
fixed against float, lone bursts, AWGN      within 0.3 dB  PER 1e-2 at 8.43 dB against 7.93 dB    missed,     ``ra-target-lone``,
                                                           Eb/N0, +0.51 dB                        see below   512 bursts at each of 7.0, 7.5, 8.0, 8.5 dB
fixed against float, lone bursts, fading    within 0.3 dB  PER 1e-2 at 13.00 dB against 12.90 dB  met         same run, 512 bursts at each of 12, 14, 16, 18 dB
                                                           Eb/N0, +0.10 dB
residual, AWGN, Es/N0 = 30 dB               ≤ −30 dB       mean −35.9 dB, 99th percentile         met         ``ra-target-residual``, 320 bursts in 40 frames
                                                           −32.0 dB, worst −31.5 dB
residual, fading, Es/N0 = 20 dB, s = 3      ≤ −15 dB       mean −11.6 dB, 99th percentile         missed      same run, 320 bursts in 40 frames
                                                           −5.5 dB, worst −3.2 dB
two bursts in one slot, 15 dB apart         ≥ 99%          1,023 of 1,024 slots (99.90%, 95%      met         ``ra-target-two-burst RA_TARGET_SCALE=0.5``,
                                                           lower bound 99.56%)                                1,024 slots in 64 frames
throughput ratio, AWGN, load 0.3            ≥ 90%          0.3242 against 0.3242, 100.0%          met         ``ra-target-throughput``, 32 frames,
                                                                                                              186 bursts
throughput ratio, AWGN, load 0.5            ≥ 90%          0.3633 against 0.3633, 100.0%          met         same run, 32 frames, 237 bursts
throughput ratio, AWGN, load 0.7            ≥ 90%          0.4023 against 0.4023, 100.0%          met         same run, 32 frames, 355 bursts
throughput ratio, fading, load 0.3          ≥ 90%          0.2461 against 0.2461, 100.0%          met         same run, 32 frames, 134 bursts
throughput ratio, fading, load 0.5          ≥ 90%          0.3438 against 0.3691, 93.1%           met         same run, 32 frames, 258 bursts
throughput ratio, fading, load 0.7          ≥ 90%          0.4043 against 0.4727, 85.5%           missed      same run, 32 frames, 348 bursts
false candidates, noise alone               ≤ 1e-2/slot    none in 1,536 slots (95% upper bound   met         ``ra-target-noise RA_TARGET_SCALE=0.25``,
                                                           2.0e-3), from the CANDIDATES counters              1,536 slots in 96 frames
false deliveries, noise alone               ≤ 1e-5/slot    none in 76,800 slots on the            not shown   same run, 76,800 slots in 4,800 frames
                                                           bit-exact model (95% upper bound
                                                           3.9e-5)
==========================================  =============  =====================================  ==========  ===============================================

The floating-point receiver on the same stored frames gives nearly the same
figures everywhere. Its residual is −36.0 dB on AWGN and −11.6 dB under
fading, it delivers both bursts in 1,023 of the 1,024 slots, and it finds no
candidate in the 1,536 slots of noise.

The PER points of the fixed-point target were:

======  ======  =================  =================  ========================
Eb/N0   bursts  design errors      float errors       lost by the design
(dB)                                                  alone, by float alone
======  ======  =================  =================  ========================
7.0     512     67 (1.3e-1)        67 (1.3e-1)        7, 7
7.5     512     22 (4.3e-2)        22 (4.3e-2)        1, 1
8.0     512     6 (1.2e-2)         4 (7.8e-3)         2, 0
8.5     512     5 (9.8e-3)         5 (9.8e-3)         1, 1
12.0    512     13 (2.5e-2)        11 (2.1e-2)        2, 0
14.0    512     2 (3.9e-3)         2 (3.9e-3)         0, 0
16.0    512     0                  0                  0, 0
18.0    512     0                  0                  0, 0
======  ======  =================  =================  ========================

The first four rows are AWGN and the last four fading. On AWGN the PER is
nearly flat between 8.0 and 8.5 dB, where the design lost 6 and 5 bursts and
the floating-point receiver 4 and 5. The crossing of 1e-2 lies on that flat
part, so two bursts move it by half a decibel. Over the four AWGN points the
design alone lost 11 bursts and the floating-point receiver alone 9, on the
same noise, which gives no sign of a real difference. The run therefore
cannot show the target either way, and we report the figure as measured and
missed. A larger run was not made.

Throughput is given as distinct bursts delivered per slot by the design and
by the floating-point receiver with perfect cancellation on the same stored
frames. The floating-point receiver with its own cancellation delivered
0.3359 and 0.4004 under fading at the loads 0.5 and 0.7, and the same as the
design elsewhere. Nothing was delivered that was not sent. An earlier run on
other draws, 16 frames a condition, gave 91.9%, 87.4% and 83.8% under fading
at the loads 0.3, 0.5 and 0.7, so the load of 0.5 lies near the target and 32
frames cannot settle it. The floating-point receiver with its own
cancellation loses as much, so the loss under fading comes from the
cancellation as planned (run M7) and not from the fixed point.

The residual under fading misses its target by the same margin as the
floating-point run M2, because the sync word takes the gain of the first
payload segment while the channel moves. The loss is the estimator's and not
the fixed point's. The false deliveries cannot be shown at 1e-5 by 76,800
slots. The 19 false candidates that the bit-exact model found there all
failed the CRC or the header check, in line with the estimate under Results
above.

``make test`` runs a short smoke of the same script
(``ra_targets_smoke``) on the build with checkers: one frame of four slots on
every carrier at Eb/N0 = 12 dB, where every burst must be delivered, the
design must equal the bit-exact model, and every bank read back after SIC
must equal the model's.
