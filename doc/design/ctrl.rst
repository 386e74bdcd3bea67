Control unit
============

The control unit holds the registers, the shadow store and the per-channel
apply handshake. It also keeps the admission sums, the coefficient bank locks
and the event counters. Everything a channel needs every cycle (enables,
rates, banks, quotas, apply states) is held in reset flops, and the larger
tables sit behind the RAM wrappers.

==================  =========================================================
module              contents
==================  =========================================================
rdm_ctrl            sample counter and the connections of the parts below
rdm_ctrl_regs       APB decode and access sequence, set checks and quota,
                    register read data, IRQ_STATUS, IRQ_ENABLE, DROP_COUNT
                    and OVERRUN_COUNT
rdm_ctrl_shadow     shadow store and its four ports
rdm_ctrl_apply      apply handshake, active and pending sets, stamp tables
rdm_ctrl_admit      admission scan
rdm_ctrl_count      one table of per-channel counters
==================  =========================================================

The register block talks to the rest of control only through
``rdm_ctrl_reg_if``. It drives the host requests (shadow port, command, stamp
and counter operations, admission candidate) and reads the channel status and
the interrupt causes.

The datapath units report queue overflows through ``rdm_overflow_if``, one
flag from each unit, and any flag sets INTERNAL_OVERFLOW.

The register and shadow word layouts are packed structs in ``rdm_pkg``
(``reg_*_t`` and ``sh_*_t``), with the field names of the interface
document's register tables. Control, timing recovery and the framer take
every field through them.

APB access
----------

An access is decoded in its first access-phase cycle. Address, strobe,
read-only and bank lock checks are made there, as are writes to IRQ_STATUS
and IRQ_ENABLE, global counter reads and clears, and the slot of a
per-channel counter read or clear. PREADY is a registered state, so every
access has at least one wait cycle.

===================  ====================================================
access               waits for
===================  ====================================================
global register      nothing (two cycles)
counter              the counter pipeline (four cycles)
stamp register       the stamp RAM read (three cycles)
shadow word          a slot on the shadow port and its read data
coefficient          ``coef.ack``
COMMAND              six shadow reads, the set checks and one scan
===================  ====================================================

The longest access is a COMMAND on the large build. Each shadow read can wait
16 cycles for unit loads, the checks take four cycles and the scan takes
NUM_CH + 2, so the wait is below 180 cycles and within the 256 that the
interface allows.

Shadow store
------------

The store is a one-port RAM of NUM_CH × 16 words of 32 bits with a registered
output. The three unit ports and the host share it. Units go first and rotate
among themselves. A host access that has waited 16 cycles takes the next
slot, which bounds its wait while a burst of markers loads. Read data returns
two cycles after the grant, in grant order on each port.

Writes to SH_CTRL and SH_FREQ also update the pending flops that the
channelizer reads (``pend_en``, ``pend_rate``, ``pend_bank``, ``pend_freq``).
Shadow writes are refused outside IDLE, so these flops are stable from the
command until the marker issues.

Apply handshake
---------------

A command takes effect in the cycle its access completes, and the sample
count in that cycle is its stamp n_c. A flush, or a commit on a disabled
channel, goes to WAIT_INJECT with no samples left to wait, so the marker is
due at sample n_c. A commit on an enabled channel raises ``park.req`` and
waits for the framer's report.

A park report of stamp n_p gives the distance d = n_p + D_APPLY − s modulo 2^16,
where s is the low half of the sample count in the report cycle. The channel
then waits for d further accepted samples (d − 1 if a sample is accepted in
the report cycle). A distance that is negative as a 16-bit number means the
injection sample has already been accepted. INTERNAL_OVERFLOW is then set and
the marker is due at the next sample.

``sched.inject_due`` is set in the cycle after the acceptance of the
injection sample and stays high until ``sched.inject_valid`` names the
channel. That cycle moves the channel to IN_FLIGHT, copies the pending
enable, rate, bank and quota to the active flops and writes the restart stamp
(the injection sample plus one). The retirement from the output unit returns
the channel to IDLE and sets APPLY_DONE.

The unit adds no cycle to the latency that D_APPLY covers. A report is turned
into a sample count in the cycle it arrives.

A report is taken whenever its channel is in WAIT_IDLE. The only exception is
the completion cycle of an accepted FLUSH of the same channel, where the flush
moves the channel to WAIT_INJECT and the report is dropped. The register
block keeps one ``overtaken`` flag for the command in progress. It is set when
the channel named by the command takes a report during the access, and a set
flag refuses the command at completion. In the first access cycle the request
registers still hold the previous access, so that cycle compares the report
with the channel field of PWDATA.

Admission
---------

A scan visits one channel a cycle and sums the rate units and pages charged
to it, with one register stage between the channel mux and the adders. Its
result is RATE_USED and PAGES_USED. A command restarts the scan with its own
candidate in place of the channel's charge and is decided on the result.
Taking the held counts from a scan is safe, because during a scan no charge
can rise.

The quota is computed over three cycles as R·C, then
MAX_BLOCKS·(R·C − 2), then the page count of the specification.

Counters
--------

Each per-channel counter table keeps the low byte of every counter in flops
and the upper 24 bits in a RAM. An event increments its channel's low byte at
once, through one shared 8-bit adder behind a channel mux, so events that
arrive in every cycle are all counted. When a low byte wraps, the channel's
carry bit is set. A read-modify-write pipeline on the RAM adds waiting
carries, lowest channel first, in every cycle that no host operation needs
the RAM. The next carry is picked a cycle ahead and registered, because the
48-bit priority encoder in front of the RAM read address missed the clock by
0.02 ns in synthesis. A pick whose carry a clear has dropped meanwhile is
skipped.

Events and host operations enter through one register stage together, which
keeps their order and keeps the APB decode off the counter select. A read
takes the RAM slot and, in the same cycle, a snapshot of the low byte and the
carry bit of its channel. Both still exclude the event of the access cycle,
so a read returns the count before it. The read data is the RAM word, plus
one if the carry was waiting, above the low byte. A clear writes zero to the
RAM word, drops the carry and sets the low byte to 1 if an event of the same
channel is counted in that cycle, and to 0 otherwise.

A carry waits at most until the carries ahead of it are written. Host
operations take at most one RAM slot in four cycles, and a channel sets a new
carry only after 256 more of its own events, so a carry is always written long
before the next one of its channel. A carry that finds the previous one still
waiting sets INTERNAL_OVERFLOW and fails an assertion.

The slot cycle also looks up the channel's written bit and whether the update
ahead of it writes the same channel. Both are registered, so the update cycle
holds only a select of the forwarded value, the RAM word or zero, and the
increment. The increment adds to each byte a carry taken from an AND of the
bytes below it. With the lookups in the update cycle and a plain 32-bit add,
which synthesis builds as one ripple chain, the update missed the 61.44 MHz
clock by 1.8 ns.

The global counters (SAMPLE_COUNT, DROP_COUNT, OVERRUN_COUNT) are flops with
the same rules. Each counts in bytes whose carries are registered with the
count, so an event that arrives late in the cycle starts a carry chain of at
most eight bits. SAMPLE_COUNT is kept beside the apply handshake and passed
to the register block.

Stores
------

==================  ===============  ==================================
store               size (large)     contents
==================  ===============  ==================================
shadow store        768 × 32         shadow sets
restart stamps      48 × 32          RESTART_STAMP
commit stamps       48 × 32          COMMIT_STAMP
park stamps         48 × 16          PARK_STAMP
counters            3 × 48 × 24      BURST_COUNT, FALSE_ALARMS, FADE_ONSETS
                                     (upper 24 bits, the low bytes are flops)
==================  ===============  ==================================

The stamp and counter tables read back zero for a channel until it is first
written after reset, using a written bit per channel, because their RAMs are
not reset.

The only queue is the carry bit of each channel in front of each counter
table, bounded as described under Counters.

Settled here
------------

* "The same cycle" for counter reads and clears, W1C clears and the bank
  lock check is the first access-phase cycle of the APB access.
* A park report is taken whenever its channel is in WAIT_IDLE, except in the
  completion cycle of an accepted FLUSH of that channel. A FLUSH whose channel
  took its report during the access is refused at completion.
* A shadow set locks its bank from its first SH_CTRL write after reset,
  whether or not it enables the channel.
* FALSE_ALARMS counts the close event of the output unit, so a false alarm
  is counted when it closes, whether it is later delivered or dropped.
  BURST_COUNT counts the delivery event and DROP_COUNT the drop event.
* A marker or a retirement that the handshake does not expect sets
  INTERNAL_OVERFLOW, as does a counter carry that finds the previous one of
  its channel still waiting.
