Raichur-DEMOD interface
=======================

This note gives everything seen at the ports and registers of ``rdm_top``.
The behaviour behind it is in the specification (doc/specification.rst).

Ports
-----

=====================  =====  =====  ==============================================
port                   dir    width  meaning
=====================  =====  =====  ==============================================
clk                    in     1      61.44 MHz clock, every flop
rst_n                  in     1      synchronous reset, active low
s_axis_tvalid          in     1      input sample valid (no TREADY)
s_axis_tdata           in     32     [15:0] I, [31:16] Q, signed
m_axis_tvalid          out    1      output word valid
m_axis_tready          in     1      sink ready
m_axis_tdata           out    32     status or payload word
m_axis_tuser           out    13     see Output stream
m_axis_tlast           out    1      last word of a burst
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

Parameters of ``rdm_top``: ``NUM_CH`` (48 or 8), ``RATE_BUDGET`` (96 or 16)
and ``POOL_WORDS`` (8,192 or 2,048). The file lists rtl/rdm_large.f and
rtl/rdm_small.f set them for the two shipped builds.

Reset
-----

``rst_n`` is sampled on the rising edge of ``clk``. While it is low every
channel is disabled and idle, every queue is empty, status and counters are
zero, ``pready``, ``m_axis_tvalid`` and ``irq`` are low, and input samples are
ignored. An APB access that has not completed when ``rst_n`` is sampled low
never completes and changes nothing. The cycle after ``rst_n`` is sampled
high, the block takes an APB access, an input sample and a TREADY change
normally. RAM contents (shadow
store, coefficients, contexts, pool) are not reset. Nothing depends on them
until the host writes them, and every channel context is cleared by the APPLY
marker that enables it.

Input spacing
-------------

A sample is presented in each cycle in which ``s_axis_tvalid`` is high and
the block is out of reset. At a spacing of at least S_min cycles (the
specification, Input overrun) every sample is accepted and no internal queue
overflows. Below S_min, how many samples are lost to input overrun is not
specified, but every sample presented is either accepted or lost, so
SAMPLE_COUNT plus OVERRUN_COUNT, modulo 2^32, equals the samples presented
since reset while OVERRUN_COUNT is not cleared. Below S_min, INTERNAL_OVERFLOW
can also set, because a unit's queue can overflow or a park report can come
late, and the bursts of every channel are then not specified.

APB errors
----------

A transfer completes with ``pslverr`` high and changes nothing when:

* the address is not mapped (including per-channel addresses of channels at or
  above ``NUM_CH`` and the reserved words of a channel);
* a write has ``pstrb`` other than 4'b1111;
* a write goes to a read-only register;
* a shadow write goes to a channel whose apply state is not IDLE;
* a COMMAND is refused (see COMMAND);
* a coefficient write goes to a locked bank.

``pready`` may be held low while an access waits for a coefficient RAM idle
cycle, a shadow store read slot or the admission sum. No access waits more
than 256 cycles.

Register map
------------

Global registers
~~~~~~~~~~~~~~~~

=======  ================  ======  ============  ==========================================
offset   name              access  reset         fields
=======  ================  ======  ============  ==========================================
0x0000   ID                RO      0x5244_4D01   block identifier
0x0004   BUILD             RO      build         [7:0] NUM_CH, [15:8] RATE_BUDGET, [31:16] pool pages
0x0008   IRQ_STATUS        W1C     0             [0] APPLY_DONE, [1] COMMIT_REFUSED, [2] BURST_DROPPED, [3] INPUT_OVERRUN, [4] INTERNAL_OVERFLOW
0x000C   IRQ_ENABLE        RW      0             same bits as IRQ_STATUS
0x0010   SAMPLE_COUNT      RO      0             accepted samples, wrapping
0x0014   COMMAND           WO      n/a           [5:0] channel, [8] COMMIT, [9] FLUSH
0x0018   RATE_USED         RO      0             [7:0] rate units charged
0x001C   PAGES_USED        RO      0             [9:0] pages charged
0x0020   DROP_COUNT        RC      0             dropped bursts, all channels
0x0024   OVERRUN_COUNT     RC      0             samples lost to input overrun
0x0028   APPLY_BUSY_LO     RO      0             bit c: channel c (0 to 31) is not IDLE
0x002C   APPLY_BUSY_HI     RO      0             bit c: channel 32 + c is not IDLE
=======  ================  ======  ============  ==========================================

RC registers are read-only counters that a write of any value clears.
RATE_USED and PAGES_USED are the sums of a scan that visits one channel a
cycle, and the admission of every COMMAND restarts the scan. They show a
change of a channel's charge within 2·NUM_CH cycles, counted from the later of
the change and the completion of the last COMMAND. While admissions follow
each other less than 2·NUM_CH + 2 cycles apart, they keep their value.
Bits 31:5 of IRQ_STATUS and IRQ_ENABLE are ignored on writes and read as
zero. A read of COMMAND returns zero and completes without error.

``irq`` is high while (IRQ_STATUS & IRQ_ENABLE) is not zero. APPLY_DONE sets
when any channel's marker retires, COMMIT_REFUSED when a COMMAND is refused,
BURST_DROPPED when a burst is dropped, INPUT_OVERRUN when a sample is lost and
INTERNAL_OVERFLOW when an internal queue overflows or a park report comes too
late. Writing 1 to a bit clears it.

COMMAND
~~~~~~~

A write to COMMAND with exactly one of COMMIT and FLUSH set asks for the
channel's shadow set to be applied. It is refused when the channel number is
not below ``NUM_CH``, when both or neither bit is set, when the state in the
first cycle of the access phase does not allow it (a commit outside IDLE, a
flush in WAIT_INJECT or IN_FLIGHT), when admission refuses the set (see the
specification, Admission), or when it is a FLUSH and its channel takes its
park report before the cycle PREADY is high. A refused command changes
nothing but IRQ_STATUS.COMMIT_REFUSED. An accepted command
records the commit stamp n_c in the channel's COMMIT_STAMP register.

Coefficient RAM
~~~~~~~~~~~~~~~

Tap t of bank b is at 0x1000 + 0x400·b + 4·t (b < 8, t < 256), RW, 18 bits
signed in [17:0]; reads return the value sign-extended to 32 bits. There is
no reset value. A write to a locked bank is refused.

Per-channel registers
~~~~~~~~~~~~~~~~~~~~~

Channel c occupies 0x4000 + 0x80·c. Words 0 to 11 are its shadow set, RW,
with no reset value (the shadow store is SRAM). Every bit written is stored
and read back, and bits not named here are ignored by the datapath.

=======  ===============  ======  =====================================================
offset   name             access  fields
=======  ===============  ======  =====================================================
0x00     SH_CTRL          RW      [0] ENABLE, [2:1] RATE (0: 2,400, 1: 4,800, 2: 9,600), [6:4] BANK
0x04     SH_FREQ          RW      [31:0] frequency word, signed
0x08     SH_DET_THR       RW      [31:0] radiometer detect threshold
0x0C     SH_FADE_THR      RW      [31:0] radiometer fade threshold
0x10     SH_TIMING        RW      [2:0] ACQ_STEP, [15:8] N_TRACK, [25:16] N_MAX, [31:26] FADE_STEP
0x14     SH_SHAPE         RW      [4:0] ROWS (R), [12:8] COLS (C), [21:16] MAX_BLOCKS
0x18     SH_SYNC_CFG      RW      [5:0] SYNC_LEN, [12:8] SYNC_THR (sixteenths)
0x1C     SH_POST_CFG      RW      [5:0] POST_LEN, [12:8] POST_THR, [18:16] POST_WIN (W), [31:20] FADE_LIMIT (symbols)
0x20     SH_SYNC_LO       RW      sync symbols 0 to 15, symbol i in [2i+1:2i], symbol 0 sent first
0x24     SH_SYNC_HI       RW      sync symbols 16 to 31
0x28     SH_POST_LO       RW      postamble symbols 0 to 15
0x2C     SH_POST_HI       RW      postamble symbols 16 to 31
0x40     STATE            RO      [1:0] apply state (0 IDLE, 1 WAIT_IDLE, 2 WAIT_INJECT, 3 IN_FLIGHT), [4] active enable, [6:5] active rate, [10:8] active bank
0x44     RESTART_STAMP    RO      first sample of the active set (reset 0)
0x48     COMMIT_STAMP     RO      n_c of the last accepted command (reset 0)
0x4C     PARK_STAMP       RO      [15:0] n_p of the last park report taken (reset 0)
0x50     QUOTA            RO      [9:0] active quota in pages, [25:16] pages held
0x54     BURST_COUNT      RC      bursts delivered
0x58     FALSE_ALARMS     RC      bursts closed with end cause NO_POSTAMBLE or LOST
0x5C     FADE_ONSETS      RC      falls of present inside a burst
=======  ===============  ======  =====================================================

Offsets 0x30 to 0x3C and 0x60 to 0x7C are reserved and unmapped.

Counters
~~~~~~~~

Each counter counts one event, in the cycle the event reaches control. A read
returns every event that reached control before the first cycle of its access
phase, and none after. Where the event is seen at the ports, the table gives
the first cycle in which an access phase can start and include it, so no
count lags its event there by more than two cycles.

=============  ==============================================  ==========================================
counter        event                                           first access phase that includes it
=============  ==============================================  ==========================================
SAMPLE_COUNT   a sample is accepted                            two cycles after the sample is presented
OVERRUN_COUNT  a sample is lost to input overrun               two cycles after the sample is presented
BURST_COUNT    the sink takes the last word of a burst         two cycles after that transfer
FALSE_ALARMS   the CLOSE of a burst with end cause             the first cycle in which the burst's
               NO_POSTAMBLE or LOST reaches the output unit    status word is valid on ``m_axis``
DROP_COUNT     the output unit drops a burst                   the first cycle in which the drop shows
                                                               in IRQ_STATUS.BURST_DROPPED (and in
                                                               ``irq``, if enabled)
FADE_ONSETS    a fade onset of the framer inside a burst       not seen at the ports
=============  ==============================================  ==========================================

FALSE_ALARMS measures the receiver and does not depend on the sink. It
counts a burst at its close whether the burst is then delivered, still waits
in the pool or is dropped. The CLOSE of a dropped burst still reaches the
output unit, in a cycle the ports do not show, but always before the status
word of the channel's next burst is valid. FADE_ONSETS counts every fade onset
event of the framer (the specification, Burst framer, States), whatever then
happens to the burst. A dropped burst adds:

=============  =========================================================
counter        what a dropped burst adds
=============  =========================================================
BURST_COUNT    nothing
DROP_COUNT     one, when it is dropped
FALSE_ALARMS   one at its close, if its end cause is NO_POSTAMBLE or LOST
FADE_ONSETS    its fade onsets, as they happen
=============  =========================================================

A burst cut by a flush ends as TRUNCATED and is not a false alarm. Counts are
kept across applies, disables and flushes. Only reset and a host clear set
them to zero.

Counter access rules. A read returns the count before an increment in the
same cycle. A clear that meets an increment leaves the count at 1, so no
event is lost or counted twice. Counters wrap at 2^32.

Output stream
-------------

Each burst leaves as one packet: a status word, then the payload words.
While ``m_axis_tvalid`` is low, TDATA and TUSER carry no meaning and can be
unknown after reset. TLAST is low then.

===============  ===========================================================
TUSER bits       meaning
===============  ===========================================================
[5:0]            channel
[6]              start: the status word
[7]              end: the last word (same as TLAST)
[8]              truncated: the burst ended as TRUNCATED (every word)
[9]              fade: some symbol of this payload word had the fade tag
[12:10]          quality: symbols of this word whose decoded point differs
                 from the hard decision, saturated at 7
===============  ===========================================================

Status word:

===========  ==============================================================
bits         meaning
===========  ==============================================================
[15:0]       payload bit count (2 per decoded symbol)
[21:16]      channel
[23:22]      end cause: 0 NORMAL, 1 NO_POSTAMBLE, 2 LOST, 3 TRUNCATED
[24]         an earlier burst of this channel was dropped since the last
             status word of this channel
[31:25]      zero
===========  ==============================================================

Payload bits follow LSB first: decoded symbol s of the burst has z1 at bit
2s mod 32 and z2 at bit 2s + 1 mod 32 of word s div 16. The last word is
zero-padded. A burst with no payload is only the status word, with start, end
and TLAST together. Fade and quality are zero on the status word.

End causes
~~~~~~~~~~

=============  =============================================================
cause          when
=============  =============================================================
NORMAL         the postamble was found within its window after a block
NO_POSTAMBLE   MAX_BLOCKS blocks passed with no postamble in the last window
LOST           ``present`` stayed low for more than FADE_LIMIT symbols
TRUNCATED      a flush (or any apply) reached the framer inside a burst
=============  =============================================================

Where requests meet
-------------------

APB serializes host accesses, so two host requests never meet. The cases below
are a host access meeting an event of the datapath in the same cycle. A
command or shadow write is checked against the channel's apply state in the
first cycle of its access phase and takes effect in the cycle PREADY is high.
A park report is taken only in WAIT_IDLE, and a marker issues only in
WAIT_INJECT.

==========================================  ====================================================
requests                                    outcome
==========================================  ====================================================
COMMAND and an accepted sample              the sample is n_c, the counter value in the
                                            cycle PREADY is high
park report and a COMMIT of its channel     the commit is refused (the channel is not IDLE)
                                            and the report is taken
park report and an accepted FLUSH of its    the flush takes effect and the report is ignored;
channel, in the cycle PREADY is high        one marker issues, at the flush's n_c
park report and a refused FLUSH of its      the report is taken as if the access had not come
channel
park report earlier in the access phase     the report is taken, the channel goes to
of a FLUSH of its channel                   WAIT_INJECT and the flush is refused
park report and a shadow write to its       the write is refused (the channel is not IDLE)
channel                                     and the report is taken
park report and its own injection sample    the marker issues in the sweep of that sample;
(n_p + D_APPLY accepted in the report       a report whose injection sample has already
cycle)                                      passed sets INTERNAL_OVERFLOW and the marker
                                            issues at the next sample
park report and the marker slot of its      the channel is in WAIT_INJECT, so the report is
channel                                     ignored and changes nothing
COMMAND or shadow write and a marker        the access sees the state before the retirement
retirement on the same channel              and is refused
shadow write and a commit                   serialized by APB; the commit freezes the set
                                            written before it
commit and flush on one channel             serialized; a flush after a commit is taken in
                                            WAIT_IDLE and refused after the park report
coefficient write and a bank lock change    the lock is checked in the first cycle of the
                                            access phase; a bank locked then stays refused
                                            for that access
counter read and an increment               the read returns the count before the increment;
                                            "the same cycle" is the first cycle of the access
                                            phase, for reads, clears and W1C writes alike
counter clear and an increment              the count becomes 1
sticky cause set and its W1C clear          the cause stays set
admission and a change of held pages        the held counts of the evaluation cycle are used;
                                            a count above a quota can only fall
APB shadow read and unit loads              unit loads go first, the APB read waits
two channels' markers in one sweep          each issues in its own slot, in channel order
==========================================  ====================================================
