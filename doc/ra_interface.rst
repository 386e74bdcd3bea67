Raichur-DEMOD random-access interface
=====================================

This note gives everything seen at the ports and registers of
``rdm_ra_top``, the random-access demodulator. The behaviour behind it is in
its specification (doc/ra_specification.rst).

Ports
-----

=====================  =====  =====  ==============================================
port                   dir    width  meaning
=====================  =====  =====  ==============================================
clk                    in     1      61.44 MHz clock, every flop
rst_n                  in     1      synchronous reset, active low
s_axis_tvalid          in     1      input sample valid (no TREADY)
s_axis_tdata           in     32     [15:0] I, [31:16] Q, signed
s_axis_tuser           in     1      frame mark
m_axis_tvalid          out    1      output word valid
m_axis_tready          in     1      sink ready
m_axis_tdata           out    32     status, info or payload word
m_axis_tuser           out    13     see Output stream
m_axis_tlast           out    1      last word of a packet
psel                   in     1      APB4 select
penable                in     1      APB4 enable
pwrite                 in     1      APB4 write
paddr                  in     16     byte address, bits [1:0] ignored
pwdata                 in     32     write data
pstrb                  in     4      write strobes, all four must be set
pprot                  in     3      ignored
prdata                 out    32     read data
pready                 out    1      transfer done
pslverr                out    1      transfer refused, see APB errors
irq                    out    1      level, active high
=====================  =====  =====  ==============================================

Parameters of ``rdm_ra_top``: ``NUM_CAR`` (4 or 1), ``POOL_WORDS`` (2,048 or
512) and ``RA_BANKS`` (4 or 2).

Reset
-----

``rst_n`` is sampled on the rising edge of ``clk``. While it is low every
carrier is disabled and IDLE, every queue is empty, shadow sets, status and
counters are zero, ``pready``, ``m_axis_tvalid`` and ``irq`` are low, and
input samples are ignored. An APB access that has not completed when ``rst_n``
is sampled low never completes and changes nothing. The cycle after ``rst_n``
is sampled high, the block takes an APB access, an input sample and a TREADY
change normally. RAM contents (coefficients, frame store, pool) are not reset,
and nothing depends on them until they are written.

Input spacing
-------------

A sample is presented in each cycle in which ``s_axis_tvalid`` is high and
the block is out of reset. Its frame mark counts only if the sample is
accepted. At a spacing of at least the minimum given in the specification
(Minimum sample spacing) every sample is accepted and no frame is dropped for
lack of SIC time. Below it, samples can be lost to input overrun, and
SAMPLE_COUNT plus OVERRUN_COUNT, modulo 2^32, equals the samples presented
since reset while OVERRUN_COUNT is not cleared.

APB transfers
-------------

The block takes ``paddr``, ``pwrite``, ``pwdata`` and ``pstrb`` in the setup
phase of a transfer, and they must not change until the transfer completes.

APB errors
----------

A transfer completes with ``pslverr`` high and changes nothing when:

* the address is not mapped (a global word above 0x001C, a coefficient bank
  at or above RA_BANKS, a carrier at or above ``NUM_CAR``, the reserved words
  of a carrier, and every other address);
* a write has ``pstrb`` other than 4'b1111;
* a write goes to a read-only register;
* a shadow write goes to a carrier in PENDING;
* a COMMAND is refused (see COMMAND);
* a coefficient write goes to a locked bank.

A read of COMMAND returns zero without error. ``pready`` is held low while an
access waits for the coefficient port (at most 66 cycles) or the admission
pipeline (a COMMAND that admission checks completes in the seventh cycle of
its access phase). Every other access completes in the second cycle of its
access phase, a COMMAND refused for its strobes, carrier number, bits or the
carrier's state among them.

Register map
------------

Global registers
~~~~~~~~~~~~~~~~

=======  ================  ======  ============  ==========================================
offset   name              access  reset         fields
=======  ================  ======  ============  ==========================================
0x0000   ID                RO      0x5244_5241   block identifier
0x0004   BUILD             RO      build         [7:0] NUM_CAR, [15:8] RA_BANKS, [31:16] pool pages
0x0008   IRQ_STATUS        W1C     0             see Interrupt
0x000C   IRQ_ENABLE        RW      0             same bits as IRQ_STATUS
0x0010   SAMPLE_COUNT      RO      0             accepted samples, wrapping
0x0014   COMMAND           WO      n/a           [1:0] carrier, [8] COMMIT, [9] FLUSH
0x0018   PAGES_USED        RO      0             [9:0] pool pages charged
0x001C   OVERRUN_COUNT     RC      0             samples lost to input overrun
=======  ================  ======  ============  ==========================================

RC registers are read-only counters that a write of any value clears. Bits
31:7 of IRQ_STATUS and IRQ_ENABLE are ignored on writes and read as zero.

Interrupt
~~~~~~~~~

``irq`` is high while (IRQ_STATUS & IRQ_ENABLE) is not zero. Writing 1 to a
bit clears it, and a cause that sets in the same cycle wins.

=====  ===================  ==============================================
bit    cause                sets when
=====  ===================  ==============================================
0      FRAME_DONE           a frame leaves SIC, any carrier and status
1      COMMIT_REFUSED       a COMMAND is refused (see COMMAND)
2      BURST_DROPPED        the output pool drops a packet
3      FRAME_DROPPED        the collector drops a frame
4      INPUT_OVERRUN        a sample is lost to input overrun
5      INTERNAL_OVERFLOW    a unit's queue overflows, or a marker comes out
                            of order
6      SATURATION           a stored sample or a subtraction saturates
=====  ===================  ==============================================

COMMAND
~~~~~~~

A write to COMMAND with exactly one of COMMIT and FLUSH set asks for the
carrier's shadow set to be applied. A COMMIT applies it at the carrier's next
frame boundary, and a FLUSH at once, dropping the frame in collection and
ending the frame in SIC after its current step. The command is refused when
the carrier number is not below ``NUM_CAR``, when both or neither bit is set,
when it is a COMMIT and the carrier is not IDLE in the first cycle of the
access phase, or when admission refuses the set (the specification, Control,
Admission). A refused command changes nothing but IRQ_STATUS.COMMIT_REFUSED.
A write to COMMAND with ``pstrb`` other than 4'b1111 is refused as a transfer
and changes nothing, COMMIT_REFUSED included.

Coefficient RAM
~~~~~~~~~~~~~~~

Tap t of bank b is at 0x1000 + 0x400·b + 4·t (b < RA_BANKS, t < 256), RW,
18 bits signed in [17:0]; reads return the value sign-extended to 32 bits.
There is no reset value. A bank is locked while it is the BANK of an enabled
active set, or of an enabled shadow set in PENDING. A write to a locked bank
is refused, and a read is allowed.

Per-carrier registers
~~~~~~~~~~~~~~~~~~~~~

Carrier c occupies 0x4000 + 0x100·c. Words 0x00 to 0x1C are its shadow set,
RW and reset to zero. Bits not named below are reserved: they are ignored on
writes and read as zero.

=======  ===============  ======  =====================================================
offset   name             access  fields
=======  ===============  ======  =====================================================
0x00     SH_CTRL          RW      [0] ENABLE, [2:1] RATE (0: 2,400, 1: 4,800, 2: 9,600),
                                  [5:4] BANK, [15:8] QUOTA (output pool pages)
0x04     SH_FREQ          RW      [31:0] frequency word, signed
0x08     SH_FRAME         RW      [4:0] N_S, [15:8] L_S, [19:16] G, [27:24] I_MAX
0x0C     SH_OFFSET        RW      [23:0] frame offset O in input samples
0x10     SH_BURST         RW      [4:0] ROWS (R), [12:8] COLS (C), [17:16] REPLICAS,
                                  [26:24] SEG (estimation segment 2^SEG symbols)
0x14     SH_SYNC_CFG      RW      [5:0] SYNC_LEN (L_sync), [15:8] DET_THR (1/256),
                                  [19:16] SHIFT (storage shift)
0x18     SH_SYNC_LO       RW      sync symbols 0 to 15, symbol i in [2i+1:2i], symbol 0 sent
                                  first, each a 2-bit value q sent as m = 2q
0x1C     SH_SYNC_HI       RW      sync symbols 16 to 31
0x40     STATE            RO      [1:0] apply state (0 IDLE, 1 PENDING, 2 DRAINING),
                                  [2] a marker is waiting or due, [4] active ENABLE,
                                  [6:5] active RATE, [9:8] active BANK, [12] collecting,
                                  [13] a frame is in SIC
0x44     QUOTA            RO      [9:0] quota in force in pages, [25:16] pages held
0x48     LAST_FRAME       RO      [15:0] frame number, [18:16] status, [27:24] passes
0x4C     LAST_COUNTS      RO      [7:0] candidates, [15:8] decodes, [23:16] errors,
                                  [31:24] duplicates
0x50     FRAMES           RC      frames that left SIC
0x54     FRAMES_DROPPED   RC      frames dropped whole (CUT, DROPPED, SHORT, RETUNE)
0x58     CANDIDATES       RC      candidates judged by the acceptor
0x5C     BURSTS           RC      packets delivered at the sink
0x60     ERRORS           RC      candidates failing the CRC or the header check
0x64     DUPLICATES       RC      candidates equal to a burst already resolved
0x68     CANCELLATIONS    RC      replicas subtracted
0x6C     SINK_DROPS       RC      packets dropped by the output pool
0x70     SATURATIONS      RC      stored samples and subtractions that saturated
0x74     BOUND            RO      SIC bound of the active set in cycles (0 if disabled)
=======  ===============  ======  =====================================================

Offsets 0x20 to 0x3C and 0x78 to 0xFC are reserved and unmapped.

Frame status codes (LAST_FRAME [18:16]): 0 DONE, 1 CAPPED, 2 FLUSHED, 3 CUT,
4 DROPPED, 5 SHORT, 6 RETUNE. LAST_FRAME and LAST_COUNTS hold the carrier's
last frame that left SIC or was dropped. A dropped frame shows zero passes and
counts.

The QUOTA field must be at least one packet: 3 + ceil((R·C − 2) / 16) words in
pages of 16, which is one page for every R·C that admission allows. The sum
of the carriers' charges must fit the pool (the specification, Control,
Admission).

Counters
~~~~~~~~

Each counter counts the events of its carrier in the cycle they reach
control. A read returns every event that reached control before the first
cycle of its access phase, and none after. A clear that meets an increment
leaves the count at the increment (1, or 2 for SATURATIONS). Counters wrap at
2^32 and survive applies and flushes.

===============  ===================================================  ===========================
counter          event                                                seen at the ports
===============  ===================================================  ===========================
SAMPLE_COUNT     a sample is accepted                                 two cycles after the
                                                                      sample is presented
OVERRUN_COUNT    a sample is lost to input overrun                    two cycles after the
                                                                      sample is presented
BURSTS           the sink takes the last word of a packet             two cycles after that
                                                                      transfer
SINK_DROPS       the output pool drops a packet                       with IRQ_STATUS
                                                                      .BURST_DROPPED
FRAMES           a frame leaves SIC                                   with IRQ_STATUS.FRAME_DONE
FRAMES_DROPPED   the collector drops a frame                          with IRQ_STATUS
                                                                      .FRAME_DROPPED
others           the event of the unit                                not seen at the ports
===============  ===================================================  ===========================

A packet dropped at the sink is still cancelled, so it counts in CANCELLATIONS
and SINK_DROPS but not in BURSTS.

Output stream
-------------

Each accepted burst leaves as one packet: the output pool's status word, two
info words and the payload words. Packets of one carrier leave in decode
order, and the order across carriers is free. While ``m_axis_tvalid`` is low,
TDATA and TUSER carry no meaning, and TLAST is low.

===============  ===========================================================
TUSER bits       meaning
===============  ===========================================================
[5:0]            carrier
[6]              start: the status word
[7]              end: the last word (same as TLAST)
[8]              truncated: always 0
[9]              fade: some decoded symbol of this payload word had the fade
                 tag (0 on the status and info words)
[12:10]          quality: symbols of this payload word whose decoded point
                 differs from the hard decision, saturated at 7 (0 on the
                 status and info words)
===============  ===========================================================

Status word:

===========  ==============================================================
bits         meaning
===========  ==============================================================
[15:0]       bit count, 64 + P with P = 2·(R·C − 2)
[21:16]      carrier
[23:22]      end cause, always 0 (NORMAL)
[24]         an earlier packet of this carrier was dropped since the last
             status word of this carrier
[31:25]      zero
===========  ==============================================================

Info word 0: [15:0] frame number, [19:16] slot the burst was decoded in,
[23:20] SLOT_LO, [27:24] SLOT_HI, [31:28] pass (1 for the first pass). Info
word 1: [15:0] the detector's burst start relative to the slot start in
1/64 symbol, [31:16] the detector's carrier offset in 2^-16 cycle a symbol,
signed. Both are as the candidate carried them, before the canceller's
refinement.

Payload bit b (0 ≤ b < P, header first, CRC last) is at bit b mod 32 of the
payload word b div 32. The last word is zero-padded. The packet has
3 + ceil(P / 32) words.

Where requests meet
-------------------

APB serializes host accesses, so two host requests never meet. The cases below
are a host access meeting an event of the datapath. A COMMAND or shadow write
is checked against the carrier's apply state in the first cycle of its access
phase, and a command takes effect in the cycle PREADY is high.

==========================================  ====================================================
requests                                    outcome
==========================================  ====================================================
COMMIT and a frame boundary                 the set becomes active at the first boundary from
                                            the cycle after PREADY on
COMMIT in PENDING or DRAINING               refused
FLUSH in PENDING                            the flush takes over the waiting commit and
                                            applies at once
FLUSH and the last sample of the frame in   the collector decides; the frame is handed over or
collection                                  dropped as CUT, never both
shadow write and a frame boundary           only PENDING refuses the write; a write in IDLE
                                            or DRAINING never changes the active set
shadow write and a commit                   serialized by APB; the commit takes the set
                                            written before it
apply and an accepted sample                the first sample accepted in the apply cycle or
                                            later is the injection sample, unless a frame
                                            was in collection between the commit and the
                                            apply; then the injection sample is the one
                                            stamped 128 input samples after that frame's
                                            last stored sample (specification, Control)
admission and a change of held pages or     the values of the third cycle of the access phase
another carrier's state                     are used
DRAINING ends and a COMMIT                  the state in the first cycle of the access phase
                                            decides
coefficient write and a bank lock change    the lock is checked in the first cycle of the
                                            access phase
counter read and an increment               the read returns the count before the increment
counter clear and an increment              the count becomes the increment
sticky cause set and its W1C clear          the cause stays set
frame leaving SIC and a frame drop of one   both are counted; LAST_FRAME keeps the drop
carrier in one cycle
==========================================  ====================================================
