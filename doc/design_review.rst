Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
faults they could show. A second review of the plan added cases S1 to S5. The
table keeps each failing case, its severity, the fix and the test or run that
covers it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - R1
     - Soft values shifted right by twice the level exponent are zero for a
       channel at ordinary level, so every metric is zero and the BER is 0.5.
     - serious
     - Shift by the level exponent less one, then saturate (specification,
       Doppler and differential detector).
     - ``review_level_m40`` to ``review_level_m3``: −40 to −3 dBFS,
       bit-exact against the model and decoding without error
   * - R2
     - A 16-symbol block with a 32-symbol postamble sends decoded postamble in
       a NORMAL burst.
     - serious
     - Refuse R·C < L_post + W and search only at offsets 0 to W after a
       block boundary.
     - ``ctrl_out`` testbench and ``review_post_window``: refusal of
       R·C < L_post + W; ``top_single_9600`` (R·C = L_post + W = 16 and 36)
   * - R3
     - A shared 64-tap window per channel is overwritten by a backlog of CIC
       outputs, so one channel's output depends on the others' load.
     - serious
     - The FIR writes a CIC output into the delay line only when it takes it
       from its queue; the queue is sized for the aligned case.
     - ``full_small`` (8 channels restarted together, in CI) and
       ``full_large`` (48 channels, ``make top-long``), each channel
       bit-exact against its own model run
   * - R4
     - After reset no channel is enabled, so the sweep never offers a slot for
       the first enable.
     - serious
     - The sweep covers channels that are enabled or have an injection due.
     - every top-level case (``top_*``) enables its channels after reset;
       ``make formal`` proves at 4 contexts that every enabled or due channel
       gets its slot (``sweep_members``)
   * - R5
     - The first enable runs the NCO from uninitialized RAM.
     - serious
     - The apply that enables a disabled channel starts the phase at zero.
     - ``chan`` testbench (disabled channel enabled, live frequency change,
       random initial state); every ``top_*`` case starts from random state
   * - R6
     - The park point and injection sample depended on service order, so host
       activity on one channel moved another's apply.
     - serious
     - Sample stamps, park at or after n_c, injection at n_p + D_APPLY, flush
       at n_c, no arbitration across channels.
     - ``isolation_quiet``, ``isolation_busy`` and ``isolation_same``:
       watched channels bit-identical with and without host activity on the
       others
   * - R7
     - With a stalled sink, one channel's bursts took the last free pages and
       another channel's burst was dropped.
     - serious
     - Per-channel page quotas in admission; a burst drops only at its own
       channel's quota; the drop flag survives applies.
     - ``reconfig_stalled_sink``: whole drops behind a stalled sink, the
       dropped flag surviving an apply, DROP_COUNT, no input overrun, and the
       other channel's bursts unchanged; ``reconfig_stalled_flush``: a flush
       and a quota shrink behind the stall
   * - R8
     - Admission counted words, but pages are whole, so 48 bursts of 161
       words need 528 pages of 512.
     - serious
     - Quotas in whole pages, status word included.
     - ``ctrl_out`` testbench (exact page limit and one over);
       ``review_full_bursts_small`` (a full burst on every channel, no drop)
   * - R9
     - A 16-bit deinterleaver word cannot hold two 8-bit rails and a tag.
     - minor
     - Soft rails are 7 bits.
     - lint (``make lint``) and the ``ddet`` checker's soft-range assertion;
       ``make target-fixed``: the design reaches a BER of 1e-3 within 0.3 dB
       of the floating-point receiver on the same noise
   * - R10
     - The NCO phase sat in a store accessed at the decimated rate.
     - minor
     - Phase and frequency word in a per-slot store.
     - ``chan`` testbench at S_min and below it (input overrun)
   * - R11
     - The bank lock read pending banks from the uninitialized shadow RAM.
     - minor
     - Active and pending banks in reset flops.
     - ``ctrl_out`` testbench: coefficient write in the first cycle after
       reset, writes to locked and free banks
   * - R12
     - A postamble found before the boundary left postamble symbols in the
       block already sent to the decoder.
     - minor
     - Search only at offsets 0 to W after a boundary.
     - ``frm`` testbench (postamble at each offset 0 to W);
       ``review_post_window`` and ``review_no_postamble``
   * - R13
     - A flush cleared the dropped flag, so the next status word lost it.
     - minor
     - The dropped flag survives applies.
     - ``ctrl_out`` testbench: a drop at a long stall, a flush, then a
       delivered burst with the flag set
   * - R14
     - Quality needs the hard decision, but traceback has no deinterleaver
       port.
     - minor
     - ACS stores the 3-bit hard decision beside the survivors.
     - ``dec`` testbench: mismatch flags against the model's vectors;
       ``ctrl_out`` checks the per-word quality sum

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - S1
     - A quota shrunk while an old burst still holds its pages lets another
       commit take pages the pool no longer has, and an untouched channel
       finds the free list empty.
     - serious
     - Admission charges each channel the largest of its active quota, its
       pending quota and the pages it holds.
     - ``ctrl_out`` testbench: held pages above a shrunk quota are charged
       and a commit one page over is refused; ``reconfig_stalled_flush``:
       PAGES_USED charges the held pages of a shrunk quota until they drain
   * - S2
     - A commit parks a channel on a sync symbol that is still arriving, and
       the marker clears the burst with no end marker.
     - serious
     - Park only at a SEARCH symbol with ``present`` low; a channel whose power
       never falls needs a flush.
     - ``isolation_busy``: a commit inside a sync word; the burst is
       delivered under the old set
   * - S3
     - On constant data the timing wave holds only noise and the sign detector
       walks the timing away, corrupting later blocks.
     - serious
     - The phase detector votes only when \|Re W\| + \|Im W\| is at least
       P/8, else it holds.
     - ``review_constant_run``: 1,024 symbols of constant data, then a
       random block checked against the transmitted bits
   * - S4
     - Doppler and timing averages of the previous burst pull the next
       preamble away, so a weaker burst at another offset is missed.
     - serious
     - In acquisition mode W, P and Z clear when ``present`` rises; the mode
       travels with each symbol. Z also clears when the burst state falls,
       because ``present`` can stay high between a strong burst and a weak
       one that follows it closely.
     - ``review_weak_after_strong`` (40-symbol gap) and
       ``review_weak_after_strong_close`` (24-symbol gap, 20 dB weaker), both
       builds
   * - S5
     - A slow but not stalled sink drains in close order, so one channel's
       long burst delays another's until its quota fills.
     - serious
     - A live sink accepts on average one word per 4 cycles; each quota has
       one extra page for what a channel gathers while the whole pool drains
       at that rate.
     - ``review_slow_sink``: TREADY at 25%, long bursts on two channels,
       no drop

Review of the 32·D-tap FIR
--------------------------

The change of the FIR to 32·D taps with 256-tap banks was reviewed in the
same way before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - V4
     - With 256 taps, all taps at +131,071 and a full-scale input at an NCO
       phase of 1/8 turn, the exact sum is 6.4e11, above 2^39, so a 40-bit
       accumulator wraps to −32,768 where the model gives +32,767.
     - minor
     - 42-bit accumulator, stated in the specification (FIR decimator).
     - model self-check ``test_v4_full_taps_do_not_wrap``; ``chan`` case
       ``full_scale`` (every tap at +131,071, full-scale input, NCO held at
       1/8 turn, a peak sum of 6.4e11)

Review of the RTL
-----------------

Before release the RTL was read against the specification and the interface
document by a reviewer who had not written it. Each fault had to be shown by
a failing case, and each case below failed on the RTL before its fix.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - T1
     - A FLUSH that shrinks or disables a channel's quota while a burst is
       open. The cut burst's last items reach the output after the marker
       issues, are checked against the new quota, and the burst is dropped
       although the sink is live. After a COMMIT that shrinks the quota the
       same can happen, depending on the other channels' decoder backlog.
     - serious
     - The quota in force is the larger of the old and new quotas from marker
       issue to retirement, and admission charges it (specification, Output
       and Admission).
     - ``ctrl_out`` cases ``flush_shrinks_quota`` and
       ``flush_disable_close_page``
   * - T2
     - Control unlocks the old coefficient bank when the marker issues, while
       the FIR still owes outputs of samples taken before it. A host write to
       that bank then changes old-set outputs.
     - serious
     - The old bank stays locked until the marker retires (specification,
       Coefficient banks).
     - ``ctrl_out`` case ``bank_held_until_retire``; ``chan`` case
       ``bank_reuse_after_flush``, writing the old bank once the marker has
       left the channelizer
   * - T3
     - TDATA and TUSER are unknown after reset while TVALID is low, and
       TUSER[7] stays high after a burst while TLAST is low.
     - minor
     - None in the RTL. AXI4-Stream lets a sink ignore them while TVALID is
       low, and the interface document now says so.
     - gate-level reset test (``make gate``) checks the control outputs only

Review of the receiver changes
------------------------------

After release 1.0 the plan's two receiver changes, the FIR of 32·D taps and a
second pass of the decoder, were reviewed against the requirements, the plan
and the specification. The second pass is not built, because the
floating-point receiver showed that it loses (test conditions, Decoder second
pass). The queue findings V1 and V5 apply to the one-pass decoder as built.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - V1
     - The framer returned its deinterleaver half to 0 at every marker. A
       9,600 sym/s channel completes a block in half 0 in the same sweep as
       47 channels at 2,400 sym/s with R·C = 256 and is flushed at once. The
       restarted channel writes a new burst's payload into half 0 about 10
       symbols later, which can be before the decoder has taken the queued
       block, so the TRUNCATED burst carries wrong bits without a flag.
     - serious
     - The half pointer toggles at every full block and is cleared only by
       reset (specification, Burst framer). After a flush the decoder then
       has the sync word and one smallest block, at least 24 symbols.
     - ``queue_flush_large`` (``make top-queue-long``) and
       ``queue_flush_small`` (``make test``): the aligned completion at
       S_min, a flush one sample after it and an 8-symbol sync word at the
       restart, bit-exact against the model and the TRUNCATED block against
       the transmitted bits; ``a_half_taken`` and ``a_half_readable`` in the
       framer's checker. Measured with the half still returning to
       0 at a marker, the restarted channel's first write into the half comes 29,157 cycles
       after the queued block was read (``make top-queue-long``), so the
       case cannot fail on this hazard at a legal spacing
   * - V2
     - The first re-detection summed z over i−2, i−1, i+1 and i+2 against a
       reference at i−1, so half of u_i came from pass 1's decision at i.
       Noise-free, with m = 2 sent and 3 decided, u_i lands at 120.4°, past
       the 112.5° boundary, and pass 2 repeats the error.
     - serious
     - u_i = e^(jπm_i/4)·F_i·conj(P_i), with F_i over i to i+L and P_i over
       i−1−L to i−1, which does not depend on m_i. Measured in the
       floating-point receiver before any RTL.
     - Model self-check ``test_second_pass.py`` (``make test``): a wrong
       pass-1 decision planted in a noise-free block leaves u_i at the sent
       angle for L = 1 to 3, and the old estimate gives 120.4°
   * - V3
     - y′ normalized by half of d's shift has a nominal magnitude of 4 to 6
       counts, so its rounding adds 12% to 23% to the noise at
       Es/N0 = 14 dB, more than the 0.3 dB fixed-point bound.
     - serious
     - y′ at a nominal magnitude of 32 to 48 and u at a fixed scale into the
       range of d, with the limiter acting only on outliers.
     - None. The second pass and y′ are not built, so there is nothing to
       test.
   * - V5
     - At S_min = 64 a 16-symbol block of a 9,600 sym/s channel queued
       behind 47 blocks of 256 symbols waits about 60,000 cycles, against
       about 65,500 cycles before the framer refills its half. With ACS at 4
       cycles a step it would wait 132,000.
     - serious
     - ACS and traceback at one step a cycle, and S_min also covers the
       decoder's worst-case queue (specification, Input overrun and
       Deinterleaver).
     - ``queue_block_large`` (``make top-queue-long``) and
       ``queue_block_small`` (``make test``): every channel's block completes
       in one sweep at S_min, the 9,600 sym/s block last and its next blocks
       back to back, bit-exact against the model and the transmitted bits;
       ``a_job_no_overflow`` in the decoder's checker, ``a_no_overflow``,
       ``a_half_taken`` and ``a_half_readable`` in the framer's. In the
       large build the 16-symbol block waits 20,029 cycles and its half is
       refilled 46,580 cycles after its last read (``make top-queue-long``)

Framer rules from the receiver runs
-----------------------------------

These cases came from the top-level review runs and the fading measurements.
Each failed in both models before its fix.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - U1
     - A burst 20 dB above the channel's level closes, and ``present`` stays
       high while the detector scales the noise that follows to nearly zero.
       In ``review_weak_after_strong_close`` at seed 36 a sync window of the
       last 7 postamble symbols and 9 zeros reached 16·C/A = 13.3 with
       A = 172 against a floor of 128. The framer opened 9 symbols after the
       close and missed the weak burst, sent 24 symbols after the strong one.
     - serious
     - Sync detection needs L_sync symbols since the last CLOSE as well as
       since the restart (specification, Correlation).
     - ``review_weak_after_strong_close_36`` in both builds; the case on
       seeds 1 to 10 and 36 in both builds; ``frm`` vectors with bursts that
       end NO_POSTAMBLE on the head of the sync word, where the old rule
       opened 7 false bursts
   * - U2
     - A 30 dB fade that starts inside the sync word reaches ``present`` 8
       to 11 symbols late, so the framer opens the burst on the sync symbols
       before the fade. The specification gave no outcome, and the two-block
       burst of ``review_fade_preamble`` decoded with errors in every word.
     - minor
     - The specification allows two outcomes (Fades over the sync word): no
       burst, or a burst opened at the end of its sync word that ends NORMAL
       with every block sent entirely from 20 symbols after the fade's end
       right. The design met the rule unchanged.
     - ``review_fade_sync`` in both builds; fades from each of the 16 sync
       symbols on 10 seeds in the bit-exact model

Random-access demodulator
-------------------------

The plan of the random-access demodulator was reviewed in the same way
before its RTL, by a reviewer who had the requirements, its plan and the
demodulator's plan for the reused units. The plan carries every fix below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 28 26

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - W1
     - At 9,600 sym/s with N_S = 8 and L_S = 64 (32,768 input samples a
       frame) and a frame offset of 300 input samples, the next mark came
       300 samples before the frame ended and cut it, so every frame was
       dropped as FRAME_SHORT.
     - serious
     - A mark only latches the start of the next frame. FRAME_SHORT is
       taken only when the latched start falls before the end of the frame
       in collection (specification, Frame collector).
     - ``ra_top_long_offset``: an offset larger than the free part of the
       mark period, every frame resolved, both builds; ``ra_top_frame_short``:
       a mark period one stored sample and one input sample shorter than a
       frame, FRAME_SHORT counted and no burst corrupted, both builds (a
       period one input sample short cuts nothing, because frames start on
       stored samples, 8·D input samples apart)
   * - W2
     - A burst deinterleaver of 128 words a half against the decoder's
       {row, col} address of 4 bits each. With R = 14 and C = 8 rows 8 to 13
       overwrote rows 0 to 5 and every CRC failed.
     - serious
     - Two halves of 256 words of the demodulator's deinterleaver word
       (specification, Burst demodulator).
     - ``ra_top_rows_16`` (R = 16) and ``ra_top_largest_block``
       (R·C = 112), both builds, against the model and the sent bits
   * - W3
     - The canceller used the detector's timing and offset from the sync
       word alone. With one burst 15 dB above another the timing error
       reached 0.043 symbol, the stronger burst was left at −5 dB relative
       to the weaker and the weaker was lost in 2 to 10% of slots. The sync
       word, the same for every terminal, entered the gain estimate, and the
       twin's narrow search could lock onto another burst's sync word.
     - serious
     - The canceller re-estimates timing and offset over the whole decoded
       burst, estimates gain from payload symbols only and carries the first
       segment's gain over the sync word. The twin takes the decoded copy's
       timing and offset (specification, Canceller).
     - The two-burst runs M4 and M5 of the test conditions (floating point,
       both met); ``ra_top_strong_weak`` in both builds; ``ra_top_close_pair``
       (within 0.25 symbol and 0.03·Rs), which fails on seed 1 and is a
       known issue; the floating-point check of a twin slot with a stronger
       burst 0.6 symbol away (``test_ra_float.py``)
   * - W4
     - A commit from N_S = 16, L_S = 128 (frame of 13.1 M cycles, bound
       about 5 M) to N_S = 2, L_S = 64 (0.82 M cycles) admitted both sets,
       and the last old frame held its bank while about six new frames were
       dropped.
     - serious
     - Admission also refuses a commit for which the bound of the set still
       in collection or in SIC exceeds the new frame period (specification,
       Control, Admission).
     - ``ra_top_apb_rules``: the commit at the limit and one over it, both
       builds; ``ra_top_w4_transition`` (long run): the transition at the
       largest admitted old bound, no frame dropped
   * - W5
     - The detector and demodulator read the pulse span outside the frame.
       Slot 0's window wrapped to address 8,176, never written since reset,
       and at a full frame slot 15's tail fed slot 0.
     - serious
     - Every read outside [0, N_S·L_S·4) gives zero, in the frame store's
       SIC port and in the model.
     - ``ra_top_edges_full`` and ``ra_top_edges_short``: bursts at δ = ±G in
       the first and last slots from a random initial RAM state, both
       builds; the detector and canceller testbenches with random words
       outside the frame
   * - W6
     - The fading residual of −15 dB is reachable only with 8-symbol
       segments (about −19.9 dB with true timing, −13.3 dB with 16).
     - minor
     - The target names s = 3.
     - Run M2 of the test conditions. It misses the target (−11.7 dB in
       floating point), because the first payload segment's gain carried
       over the sync word leaves −12.3 dB there; listed as a known issue
   * - W7
     - A commit restarted the channelizer at the frame boundary, so a
       slot-0 burst lay in the filters' fill transient.
     - minor
     - The channelizer gets a marker only when its own fields change, and
       the first frame after such a change is dropped as RETUNE.
     - ``ra_top_sic_commit``: a commit of SIC fields under traffic, no frame
       lost; ``ra_top_retune``: RETUNE status and count, both builds
   * - W8
     - Header and CRC need R·C ≥ 18, and a slot of L_S = 32 holds no burst.
     - minor
     - L_S from 48; admission refuses R·C < 18 and L_sync + R·C + 2G > L_S.
     - ``ra_top_apb_rules``: every admission refusal, both builds
