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
     - jobs, causes and park reports against an independent reference, and
       the model's jobs on vectors that include bursts ending NO_POSTAMBLE on
       the head of the sync word, which a sync search reaching back over the
       close would answer with a false burst
   * - unreset framer configuration at power-up
     - ``frm`` case ``unloaded_set``
     - the last channel's power-up set holds a sync length of 4, which must
       still be there when reset ends, and one present symbol reaches that
       channel before its first marker. The channel reads as idle, and the
       clean bursts that follow are checked against the reference with every
       checker assertion on
   * - Viterbi decoder, erasures, quality
     - ``dec``
     - decoder items against the model for every R and C limit, with a
       stalling sink on seed 2
   * - unreset path metrics at power-up
     - ``dec`` case ``powerup_metric``
     - two path metrics start within 1,024 of the negative and positive
       20-bit limits with the metric pipeline idle and must hold those values
       until reset ends. The bursts that follow are checked against the
       reference decoder with every checker assertion on
   * - output pool, quotas, drops, status word, AXI4-Stream
     - ``ctrl_out``
     - bursts against the testbench scoreboard, which takes each channel's
       bursts in the order sent less those the output unit reports dropped,
       under random and stalled TREADY,
       and on their own the flushes that shrink or disable the quota of a cut
       burst (``flush_shrinks_quota``, ``flush_disable_close_page``) and the
       drop of one of nine equal bursts (``equal_bursts_drop``)
   * - APB, shadow set, apply handshake, admission, bank locks, counters, irq
     - ``ctrl_out``
     - register behaviour and apply timing against the interface document, and
       on its own the old bank held from marker issue to retirement
       (``bank_held_until_retire``)
   * - FIR coefficient sets
     - model self-checks ``test_coeffs``
     - 32·D taps, symmetry, unit DC gain, droop compensation, and the rejection
       of a neighbour's band of at least 40 dB, measured from the taps and the
       CIC's own impulse response
   * - 42-bit FIR sum
     - model self-check ``test_v4_full_taps_do_not_wrap``
     - all 256 taps at +131,071 and a full-scale input at an NCO phase of
       1/8 turn: the exact sum exceeds 2^39 and the output saturates with
       the right sign at both signs
   * - coefficient bank left by a flush
     - ``chan`` case ``bank_reuse_after_flush``
     - old-set FIR outputs keep their taps when the old bank is written from
       the cycle the marker leaves the channelizer
   * - end to end, one channel at each rate, both builds
     - ``top_single_*``
     - every burst bit-exact against the model with random TREADY
   * - many channels, isolation, reconfiguration, fades
     - top-level scenarios and review cases below
     - every channel's bursts bit-exact against the model
   * - apply handshake, reset in mid-traffic, admission, bank locks and drops
       at the top level
     - ``reconfig_*``
     - bursts, stamps and register reads against the model
   * - counters, interrupt, register reset values
     - ``counters_*``
     - counters against the model's count of the same events, IRQ_STATUS
       and the irq pin, every register against include/rdm_regs.h
   * - receiver targets
     - ``target_*_short`` in CI, ``make targets`` outside it
     - BER, fixed against float, detection, false alarms and fade recovery
       under doc/test_conditions.rst, and the adjacent-channel BER on the
       bit-exact model's receiver (``target-adjacent``)
   * - apply handshake and sweep, unbounded proofs at four channels
     - ``make formal``
     - the properties of formal/README.rst, each also concurrent SVA in the
       ``ctrl_out`` and ``chan`` testbenches
   * - invariants at the top level
     - rtl/top/rdm_top_chk.sv, bound in every top-level run
     - reset quiet, stream hold, one end per started burst per channel on the
       internal links, no interleaving on m_axis, one marker per command

Top-level scenarios
-------------------

The scenarios in dv/top/scenarios.py run ``rdm_top`` against the bit-exact
model with random TREADY and a random start state. Every run enables its
channels right after reset and ends with register reads. A draw that the
model does not decode as intended is drawn again, at most four times.

===================  ======  ========  ===============================================  ============
scenario             builds  target    checks                                           review rows
===================  ======  ========  ===============================================  ============
single_*             both    test      one channel per rate, commits between bursts,    R2 R4 R5 R12
                                       R·C 16 with L_post 12 and W 4, 4 x 9 with
                                       L_post 32 and W 4, 16 x 16, 16 x 1, 1 x 16, W 0
live_change          both    test      live frequency and rate changes, disable,        R4 R5
                                       commits on a disabled channel, late enable
flush_end            both    test      flushes after blocks and during decoding,        corners
                                       flush in WAIT_IDLE, NO_POSTAMBLE, LOST, fade
isolation_*          both    test      same samples with and without random host        R6 R11 S2
                                       activity, commit inside a sync word
full_small           both    test      16 units on 8 channels restarted together,       R3 R8 S5
                                       one channel 20 dB down, stalls without drops
shapes_long          both    top-long  16 x 16 at every rate, 32-symbol patterns        R2
full_large           large   top-long  48 channels at 4,800 sym/s restarted together    R3 R8
aligned_2400_large   large   top-long  48 channels at 2,400 sym/s restarted together,   R3
                                       every 256-tap output in one sweep
mixed_large          large   top-long  40 channels of mixed rates, stalls               R3 R8 S5
isolation_large_*    large   top-long  the isolation runs, 4 watched of 26 channels     R6
===================  ======  ========  ===============================================  ============

The model's own cases (``top_single``, ``top_rates``, ``top_reconfig``,
``top_fade``) run in both builds in ``make test``.

Reconfiguration cases
---------------------

The cases in dv/top/reconfig.py run in both builds in ``make test``. After
every apply they read RESTART_STAMP, COMMIT_STAMP, PARK_STAMP and STATE
against the model.

=========================  ===========================================================  ==========
case                       checks                                                       rows
=========================  ===========================================================  ==========
reset_traffic              two resets in mid-traffic, one cutting a packet, a commit     corners
                           waiting at the second, accesses in the first cycle after
                           reset; a second seed of the random start state
commit_flush               park and injection at n_p + 128, flush ending a burst         R6
                           TRUNCATED, flush replacing a waiting commit, commands on a
                           disabled channel, refused writes while an apply is open
flush_at_park              FLUSH at n_p − 1, n_p and n_p + 1                             R6
refused_flush_at_park      refused commands back to back across the park report          R6
flush_all                  every channel flushed before one sample                       R4
commit_edges               commits at a burst's open and close stamps ±1, stamp wrap     S2
flush_traceback            flush 0, 3 and 8 samples after a 16 x 16 block                corners
admission                  exactly at the rate budget and pool, one unit or page over,   R2 R8
                           every consistency rule, refusals change nothing
coef_banks                 locked-bank writes refused, a free bank used after an apply   R11
stalled_sink               whole drops, flag across an apply, DROP_COUNT, no overrun     R7 R13
stalled_flush              flush and quota shrink behind a stalled sink                  R7 S1
ready_full                 always-ready sink, every channel at its maximum burst         R8
isolation_near_*           host activity inside every watched sync word, retunes,        R6 S2
                           coefficient writes; watched channels bit-identical
rate_change_*              a channel between watched channels at 9,600, 4,800 and       R3
                           2,400 sym/s goes from 4,800 to 2,400 sym/s (128 to 256
                           taps) and, by a commit inside a burst, to 9,600 sym/s (64
                           taps); watched channels bit-identical to a run without the
                           changes
bank_reuse_*               the same channel moves from bank 5 to bank 2, writes to      R11 T2
                           bank 5 are refused while it is locked, bank 5 is rewritten
                           with the 4,800 sym/s set once free and the channel then
                           uses it; watched channels bit-identical to a run without
                           the changes
=========================  ===========================================================  ==========

``make top-reconfig-long`` runs ready_full on 48 channels.

Random soak
-----------

The soak in dv/top/stress.py draws each case from a seed and runs it twice on
the same samples, once with host activity on every channel and once with one
channel's activity drawn again. It compares every channel with the model,
checks the irq pin, one end per burst and a departure bound of 100,000 cycles,
and requires the untouched channels to deliver the same bursts in both runs.
It takes the specification's R_APPLY as the time a marker may stay in
flight: it makes no command to the channel within it, expects APPLY_DONE
after it, and reads the channel's STATE one sample after it.

``make test`` runs seeds 1 and 2 of the large build and seeds 1 and 6 of the
small one. dv/top/stress.mk says why each seed is there, and every one of them
delivers bursts in both runs. The generator fails a CI seed whose model
delivers no burst in either run. ``make top-stress-long`` runs seeds 101 to 400,
a third of them with an overload stall that may drop bursts.

Reset cases
-----------

The cases in dv/top/resets.py run in both builds in ``make test``.

=====================  ==============================================================  =======
case                   checks                                                          rows
=====================  ==============================================================  =======
resets_registers       every count and status register driven away from zero, then a   corners
                       reset inside two bursts with samples presented and a shadow
                       write held through it; every register reads its reset value,
                       DROP_COUNT from the first cycle after reset, shadow words keep
                       their values
resets_first_access    seven resets inside bursts; a COMMIT, tap write, shadow write    corners
                       and IRQ_STATUS read held through reset see PREADY low and
                       change nothing; an IRQ_ENABLE write, tap write, SAMPLE_COUNT
                       read, refused COMMAND and accepted COMMIT in the first cycle
                       after reset; accesses cut by reset; a burst queued behind a
                       stalled sink never comes out after reset
resets_powerup_metric  the first_access case from a power-up state in which two path   corners
                       metrics lie within 1,024 of the 20-bit limits and the metric
                       pipeline is idle (dv/top/rdm_top_powerup.sv), so no checker
                       may judge them before the first block loads them
=====================  ==============================================================  =======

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
review_no_postamble      NO_POSTAMBLE at MAX_BLOCKS, then a normal burst            R12
review_full_bursts       a full-length burst on every channel, pool at its limit    R8
review_constant_run      1,024 symbols of constant data, then random data           S3
review_weak_after_*      a strong burst at +Rs/8, then one 20 dB weaker at −Rs/8,   S4 U1
                         40 or 24 symbols later, and the 24-symbol gap at seed 36
review_slow_sink         TREADY at 25%, long bursts on two channels                 S5
review_fade_preamble     a 30 dB fade over the prefix or sync word                  corners
review_fade_sync         30 dB fades from the 7th to the 16th sync symbol: each     U2
                         burst missed as in the model, or NORMAL with its blocks
                         after the fade right
review_lost_burst        a fade longer than FADE_LIMIT                              corners
review_adjacent_*        a weak channel between neighbours 20 dB stronger at 2.5    corners
                         times the rate at each rate, two bursts at Eb/N0 12 dB,
                         every bit against the transmitted bits
review_doppler_*         ±Rs/8 at every rate                                        corners
=======================  =========================================================  ==========

The weak channel of ``review_adjacent_*`` must deliver all of its 496 bits
right. We derive that bound by counting each neighbour's residue as white
noise at the 40 dB rejection that every coefficient set must reach, which is
a worst case because the neighbour's power sits mostly far from the edge of
its band. The two neighbours then add −17 dB of interference to the noise of
Es/N0 = 15 dB, which leaves 9.9 dB of Eb/(N0 + I0). The weak channel alone
reaches a BER of 1e-3 near 8.3 dB, and at 9.9 dB fewer than 0.1 errors are
expected in 496 bits. The bound is loose, because the detector's
pseudo-matched filter removes much of what the FIR passes. The 64-tap set
that 2,400 sym/s had before (13.8 dB of rejection by the definition of the
specification) gave no error in 20,160 bits at 12 dB in the bit-exact model,
so the short case would not catch it. The long figure does: run by hand
through ``dv/top/targets.py adjacent`` with bank 0 holding that set, it gave a
BER ratio of 25 over 40,320 bits at 8.25 dB.

``make target-adjacent`` gives the long figure outside CI. It runs the
bit-exact model's receiver, not the design, on 100,000 bits at each rate, once
with the weak channel alone and once with both neighbours on the same noise,
at the Eb/N0 where the channel alone gives a BER near 1e-3 in AWGN. The BER
with the neighbours, with missed bursts counted as errors, may be at most
1.5 times the BER alone. The neighbours send without a break and sit Rs/8
towards the weak channel.

Decoder queue cases
-------------------

The cases in dv/top/queue.py give the decoder's job queue its worst case at
exactly S_min, computed from the specification's formula for the case's
channels and rate units. Every channel is committed on sample 0, so all
restart together, and each burst is moved by whole samples until the model
completes every channel's first block on one stamp, which puts the blocks in
one sweep. The 9,600 sym/s channel has the highest number, so its 16-symbol
block is queued last. Each case holds the mix of one build and runs only in
that build. The harness compares every burst with the model, and the blocks
are then checked against the transmitted bits.

==================  ======  ==============  ==============================================  ====
case                build   target          checks                                          rows
==================  ======  ==============  ==============================================  ====
queue_block_large   large   top-queue-long  47 channels at 2,400 sym/s with 16 x 16 blocks   V5
                                            and one at 9,600 sym/s with 4 x 4 blocks at
                                            S_min = 64; four 4 x 4 blocks back to back, so
                                            the third refills the half of the queued one
queue_block_small   small   test            the same with 7 and 1 channels at S_min = 69     V5
queue_flush_large   large   top-queue-long  the aligned completion, then a FLUSH of the      V1
                                            9,600 sym/s channel one sample after its block
                                            end, retuning it to a free frequency where a
                                            burst with an 8-symbol sync word starts at the
                                            restart; the TRUNCATED burst carries the first
                                            block's bits and the new burst decodes
queue_flush_small   small   test            the same with 7 and 1 channels at S_min = 69     V1
==================  ======  ==============  ==============================================  ====

A sync word cannot be found before L_sync symbols have been consumed since the
restart, so a sync word that starts at the restart is the earliest that the
format allows.

At the end of every run the framer's checker prints the longest time from a
BLOCK push to the first read of its half, and the least time from the last
read of a half to the first write that refills it.

=================  ===================  ======================  ====================
case               longest BLOCK wait   least refill margin     measured by
=================  ===================  ======================  ====================
queue_block_large  20,029 cycles        46,580 cycles           ``make top-queue-long``
queue_flush_large  20,029 cycles        29,157 cycles           ``make top-queue-long``
queue_block_small  2,749 cycles         71,859 cycles           ``make test``
queue_flush_small  2,749 cycles         52,941 cycles           ``make test``
=================  ===================  ======================  ====================

Cover points
------------

The cover points are cover properties in the cover modules rtl/\*/rdm_*_cov.sv,
bound into the units. ``make coverage`` fails when one is not hit, unless it
is listed in dv/known_issues.txt.

======================  ==========================================================
module                  points
======================  ==========================================================
``rdm_out_cov``         each end cause, a status-only burst, a payload word with
                        the fade tag, a drop at OPEN and inside a burst, a
                        reported drop, TREADY low for 64 cycles and released
``rdm_ctrl_cov``        every apply state step, commit on an enabled and on a
                        disabled channel, flush in IDLE and in WAIT_IDLE, a late
                        park report, a park report meeting an accepted FLUSH of
                        its channel
``rdm_ctrl_port_cov``   each APB refusal of the interface document: an unmapped
                        global, coefficient and per-channel address, a channel at
                        or above NUM_CH, a reserved word, a partial strobe, a
                        read-only register, a shadow write outside IDLE, a locked
                        bank, and a COMMAND refused for its channel number, for
                        both bits, for neither bit, as a commit outside IDLE, as
                        a flush in WAIT_INJECT or IN_FLIGHT, as a flush whose
                        park report came first, and by admission; two samples
                        exactly S_min apart
``rdm_dec_cov``         R·C of 16 and 256, R and C of 1 and 16, each end cause, a
                        flush and a truncation during traceback
``rdm_chan_cov``        each rate, a marker and a flush marker, the FIR queue at
                        one entry per channel or more, an input overrun
``rdm_tim_cov``         N reaching N_MAX and returning to N_TRACK, timing steps
                        over 3 and 5 samples
``rdm_frm_cov``         a postamble found at each end of its window, a park
                        report, back-to-back items of one channel, a park with
                        ``present`` low after a commit inside a sync word
======================  ==========================================================

Each refused transfer falls in one class of ``rdm_ctrl_port_cov``, taken in
the order of the interface's list, so a COMMAND counts as refused by admission
only when no earlier rule refuses it. The same module asserts that every
refusal that does not depend on admission or a bank lock sets PSLVERR, and
that a read of a mapped address does not. Its S_min is the specification's
formula with N_sweep the enabled channels and U their active rates, counted
only where no injection is due. A commit counts as inside a sync word when
the framer's OPEN comes within L_sync symbols of the first symbol stamped at
or after n_c.

The points are counted over the unit benches on their seeds and over the
``top_*``, ``review_*`` and ``resets_*`` cases of both builds, with the base
run of soak seed 1 of the large build and seed 6 of the small one. The other
soak runs and the ``reconfig_*`` and ``counters_*`` cases do not run under
coverage, to keep CI within its half hour (dv/coverage/coverage.mk gives the
cost). The FIR queue cannot fill by design.
