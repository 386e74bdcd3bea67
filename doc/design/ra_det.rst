Random-access burst detector
============================

The detector streams the slot's window once through the matched filter into a
small product RAM, then correlates four neighbouring positions at a time
against the sync word from that RAM. A visit at the largest settings (G = 8,
L_sync = 32) takes 884 cycles with two candidates, against a budget of at
least 1,408. The behaviour is specified bit for bit in the specification's
detector section, so this note covers only the structure.

Structure
---------

=====================  =======================================================
module                 work
=====================  =======================================================
``rdm_ra_det``         visit handshake, window reads, correlation sequencing,
                       product RAM (``rdm_ram_2p``), result registers
``rdm_ra_det_mf``      33-tap matched filter with folded symmetric taps, the
                       products y_u·conj(y_(u−4)), staging of four products
                       a word
``rdm_ra_det_corr``    rotation and magnitude of four lanes, four
                       accumulators, then F, the threshold test and one
                       position a cycle
``rdm_ra_det_pick``    running choice of the first and second candidate
``rdm_ra_det_fine``    peak walk, parabola vertex by comparisons, metric by
                       restoring division, offset by the CORDIC
``rdm_ra_det_cordic``  vectoring CORDIC, one micro-rotation in two cycles
=====================  =======================================================

Sequence
--------

A visit runs these phases one after the other:

1. Fill. The frame store is read at one sample a cycle (8G + 4L + 33
   samples). The filter and product pipeline is 9 stages deep, and word
   u div 4 of the RAM takes products u of one group of four. The
   products y_u·conj(y_(u−4)) take two stages, the upper and lower byte
   of the second factor first and their sum next, because a 16 × 16
   multiplier missed the clock. The end of the fill is signalled with the
   last write rather than a cycle after it, so the extra stage costs no
   cycle of the visit.
2. Correlation. Group g covers positions 4g .. 4g + 3, and its term i reads
   word g + i, so all four lanes use one read. Terms stream back to back,
   L − 1 cycles a group and 2G + 2 groups. The group result is copied on the
   edge that loads the next group's first term, and it is taken out one
   position a cycle, well inside the next group's L − 1 cycles.
3. Choice. Positions arrive in ascending order. Each position is judged when
   the position two later has arrived, so its window of five F values is
   complete. ``held`` keeps the best eligible position at least four behind
   the one being judged, so when a new best appears, ``held`` is exactly the
   best second candidate to its left. Candidates to its right are kept from
   there on. No stored list is searched.
4. Fine step, once per candidate: 38 cycles, set by the CORDIC's 16
   iterations of two cycles each, with the division and the eight vertex
   comparisons running beside it. The candidate is copied into a register
   in the cycle before the step starts, and the peak walk makes its three
   comparisons side by side. The choice between the two candidates, the
   walk and the vertex set-up missed the clock by 3.3 ns in one cycle.

Storage
-------

The product RAM holds 64 words of four lanes (two rails of 24 bits each),
which covers the largest guard field value (15), so a configuration that the
control refuses still ends normally. It is written only in the fill phase and
read only in the correlation phase, and the checker asserts that the two
never meet. The choice keeps eight position records (F around the position,
C and T, about 240 bits each) and three shorter ones for the incoming
positions in flops, which is the largest share of the unit's registers.

Widths
------

========================  =============  ==============================
value                     width          bound
========================  =============  ==============================
filter sum                29 signed      2,048 × 73,265
y                         16 signed      18,316
product d                 24 signed      2,620,915
C, a rail                 29 signed      31 × 2^23
T and F                   29 unsigned    31 × 1.375 × 2^23
CORDIC X and Y            32 signed      1.65·√2 × 2^28
========================  =============  ==============================

Checks
------

The bound checker (``rdm_ra_det_chk``) asserts the visit handshake (ready
only when idle and low after reset, one done per visit, results held between
visits), the cycle budget of every visit, the configuration range that
admission guarantees, reads only during a visit and at ascending addresses,
no write on the SIC port, no RAM read and write in one cycle, and positions
in ascending order, streamed only during a visit.

The unit testbench (dv/tb/ra_det) serves the SIC port from a frame held in
the bench, with random words outside the frame that the port answers with
zero, and compares every candidate field with the bit-exact model. It also
checks each candidate against the true timing and offset of the burst that
was sent. Its cases cover δ = ±G in the first and last slots of a full
(16 × 128) and a short (2 × 66) frame, two bursts in one slot at G = 4 and at
G = 8 with L_sync = 32, noise alone, and G = 0 with L_sync = 16. The seeded
runs take every case in turn with random gaps and one reset in the middle of
a visit, after which the visit is offered again in the first cycle. The
reset sweep (case ``reset_sweep``) resets at every cycle of each visit of
the small case, waits up to seven cycles and offers the visit again, 500
visits in all, each checked against the model.

========================  ==========================================
result                    figure
========================  ==========================================
runs                      24, both simulators, all passing
visits against the model  21 a seeded run, all bit-exact
largest visit             884 cycles (G 8, L_sync 32, two candidates)
synthesis, slow corner    +2.54 ns, 45,266 cells with six 64 × 32
                          macros (``make pnr-synth-ra_det_whole``)
========================  ==========================================
