Test plan
=========

Every feature is checked against the bit-exact model or an independent
implementation in a testbench. Unit testbenches cover the hardest units
(channelizer, decoder, output with the apply sequencer). The other units are
covered by lighter unit tests and by the top-level harness, which runs
``rdm_top`` from model-generated cases and compares every channel's bursts
word by word.

Features and tests
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - feature
     - test
     - checks
   * - RAM wrappers, flops and macros
     - ``ram_1p``, ``ram_2p``
     - random access against a reference array at flop and macro sizes
   * - NCO, CORDIC mixer, CIC, FIR at each rate
     - ``chan``
     - mixer, CIC and FIR outputs against the model, aligned restarts,
       S_min spacing, live frequency change, coefficient access
   * - radiometer, thresholds, hysteresis, level exponent
     - ``top_*``
     - bursts against the model
   * - timing wave, vote gate, random walk, Farrow, F rule
     - ``tim``, ``top_*``
     - symbols against an independent reference; bursts against the model
   * - Doppler estimate, pseudo-matched filter, differential detection
     - ``top_*``
     - bursts against the model
   * - correlators, censoring, deinterleaver, end causes, parking
     - ``frm``, ``top_*``
     - jobs, causes and park reports against an independent reference
   * - Viterbi decoder, erasures, quality
     - ``dec``
     - decoder items against the model for every R and C limit
   * - output pool, quotas, drops, status word, AXI4-Stream
     - ``ctrl_out``
     - bursts against the testbench scoreboard under random and stalled TREADY
   * - APB, shadow set, apply handshake, admission, bank locks, counters, irq
     - ``ctrl_out``
     - register behaviour and apply timing against the interface document
   * - end to end, one channel at each rate, both builds
     - ``top_single_*``
     - every burst bit-exact against the model with random TREADY
   * - many channels, isolation, reconfiguration, fades
     - top-level scenarios and review cases below
     - every channel's bursts bit-exact against the model
   * - reset in mid-traffic at the top level, drops at the top level,
       counters against the model, formal proofs in CI
     - not built yet
     - listed in the known issues of the README

Top-level scenarios
-------------------

The scenarios in dv/top/scenarios.py run ``rdm_top`` against the bit-exact
model with random TREADY and a random start state. Every run enables its
channels right after reset and ends with register reads. A draw that the
model does not decode as intended is drawn again, at most four times.

===================  ======  ========  ==============================================  ============
scenario             builds  target    checks                                          review rows
===================  ======  ========  ==============================================  ============
single_*             both    test      one channel per rate, commits between bursts,   R2 R4 R5 R12
                                       R·C 16 with L_post 12 and W 4, 4 x 9 with
                                       L_post 32 and W 4, 16 x 16, 16 x 1, 1 x 16, W 0
live_change          both    test      live frequency and rate changes, disable,       R4 R5
                                       commits on a disabled channel, late enable
flush_end            both    test      flushes after blocks and during decoding,       corners
                                       flush in WAIT_IDLE, NO_POSTAMBLE, LOST, fade
isolation_*          both    test      same samples with and without random host       R6 R11 S2
                                       activity, commit inside a sync word
full_small           both    test      16 units on 8 channels restarted together,      R3 R8 S5
                                       one channel 20 dB down, stalls without drops
shapes_long          both    top-long  16 x 16 at every rate, 32-symbol patterns       R2
full_large           large   top-long  48 channels at 4,800 sym/s restarted together   R3 R8
mixed_large          large   top-long  40 channels of mixed rates, stalls              R3 R8 S5
isolation_large_*    large   top-long  the isolation runs, 4 watched of 26 channels    R6
===================  ======  ========  ==============================================  ============

The model's own cases (``top_single``, ``top_rates``, ``top_reconfig``,
``top_fade``) run in both builds in ``make test``.

Review cases
------------

The cases in dv/top/review.py are directed at the review findings and the
corner cases of the requirements. They compare with the model and, where
named, also with the transmitted bits.

=======================  =========================================================  ==========
case                     checks                                                     rows
=======================  =========================================================  ==========
review_level_*           input levels from −40 to −3 dBFS decode without error      R1
review_post_window       6 x 6 with L_post 32 and W 4, a refused 5 x 7                R2 R12
review_no_postamble      NO_POSTAMBLE at MAX_BLOCKS                                 R12
review_full_bursts       a full-length burst on every channel, pool at its limit    R8
review_constant_run      1,024 symbols of constant data, then random data           S3
review_weak_after_*      a strong burst at +Rs/8, then one 20 dB weaker at −Rs/8    S4
review_slow_sink         TREADY at 25%, long bursts on two channels                 S5
review_fade_preamble     a 30 dB fade over the prefix or sync word                  corners
review_lost_burst        a fade longer than FADE_LIMIT                              corners
review_adjacent_*        neighbours 20 dB stronger at 2.5 times the rate            corners
review_doppler_*         ±Rs/8 at every rate                                        corners
=======================  =========================================================  ==========

Cover points
------------

* Every end cause on every build (NORMAL, NO_POSTAMBLE, LOST, TRUNCATED).
* Postamble found at each offset 0 to W.
* Shapes R·C = 16 and 256, R = 1, C = 1, R = 16, C = 16.
* Apply paths: commit on an enabled channel, commit on a disabled channel,
  flush in IDLE, flush in WAIT_IDLE, late park report.
* Every APB error case.
* TREADY held low long enough to drop a burst, and released.
* Timing steps across a sample boundary in both directions (3 and 5 samples).
* N reaching N_MAX in a fade and returning to N_TRACK.
* Park with ``present`` low after a commit that landed inside a sync word.
* Sample spacing at S_min and input overrun below it.
