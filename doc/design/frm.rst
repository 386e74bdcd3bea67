Burst framer
============

The framer is a pipeline that takes one detected symbol or APPLY marker at a
time from any channel. Each item reads its channel's burst state and framer
fields, correlates the newest symbols against the sync word or the postamble
with one history read a cycle, and then runs the specification's steps in one
tail cycle: park, search, fade, postamble, block write. The tail writes the
state back, writes the deinterleaver and pushes at most one job.

Pipeline
--------

==========  =========  ============================================================
stage       cycles     work
==========  =========  ============================================================
input       1          offered item registered
accept      1          interlock, history write, state and field reads
s1          1          RAM access
s2          1          registered context, correlation plan
issue       L or 1     one history read a cycle, oldest symbol first
read        2          RAM access and output register
accumulate  1          C and A
compare     1          THR·A by shifts and adds, C > 0 and 16·C >= THR·A
tail        1          burst steps, state write back, deinterleaver write, job push
==========  =========  ============================================================

The plan in s2 correlates a SEARCH symbol only when the channel is not parked
and ``present`` is high, and a PAYLOAD symbol only after a block with its index
in the postamble window. Every other item spends one cycle in the issue stage
and reaches the tail with a zero sum, which never detects. An item takes
L + 7 cycles from acceptance to the tail (39 at most). The input register
keeps ``in.ready`` independent of the offered channel, so no path runs
combinationally from the detector's data to its ready.

Taps before the channel's restart are read as zero. The framer keeps the
channel's consumed count and a flag that 32 symbols have been seen, and a tap
older than the symbols seen contributes nothing. The history is therefore
never cleared in RAM.

The accept stage issues a context read only when the item in s2 is sure to
move on, so the RAM output register holds s2's context while it waits. This
limits acceptance to one item every two cycles, which is far above the symbol
rate. A correlating item holds the issue stage for L cycles. At the full rate
budget, with every symbol correlating over 32 symbols, the correlator would be
busy 12% of the cycles.

Interlock
~~~~~~~~~

An item is not accepted while an item of its channel is anywhere between s1
and the tail. Its state read therefore sees the write back of the item ahead,
and its history write never meets a read of its own channel. Back-to-back
symbols of one channel take L + 7 cycles each.

Markers
~~~~~~~

An APPLY marker closes the input behind it. Its shadow reads (SH_SHAPE to
SH_POST_HI, seven words) start at acceptance, while the marker travels the
pipeline. At the tail it sends CLOSE(TRUNCATED) if the channel is in PAYLOAD,
then the marker, and once the seven words are in it writes the fields and a
cleared state that keeps the deinterleaver half. In the same cycle it clears
the consumed count and the burst history, toggles the epoch and opens the
input. With the shadow port free a marker holds the input for about 15 cycles.

The tail copies the half from the state that the marker read. The state RAM
is not reset, so a channel that no marker has made live since reset reads a
zero state, and its first marker starts it in half 0 whatever the RAM holds.

Context stores
--------------

Large-build sizes are given. The wrappers map the first three stores and the
deinterleaver onto SRAM macros and the rest onto flops.

=================  ==================  =====================================================
store              size                contents
=================  ==================  =====================================================
history            NUM_CH·32 × 14      soft I and Q of the last 32 symbols
fields             NUM_CH × 181        R, C, MAX_BLOCKS, sync and postamble fields, patterns
state              NUM_CH × 39         SEARCH or PAYLOAD, parked, armed, half, block count,
                                       index, row, column, fade run
deinterleaver      NUM_CH·512 × 16     two halves of 256 words per channel
job queue          16 × 39             jobs and markers for the decoder
feedback flops     NUM_CH × 17         epoch, consumed count, burst history
channel flops      NUM_CH × 20         history full, context live, commit hold (see below)
=================  ==================  =====================================================

The deinterleaver address is {channel, half, row, column}. Its read port
belongs to the decoder, with data two cycles after the address. A word holds
the fade tag in bit 15, soft I in bits 14 to 8 and soft Q in bits 7 to 1, and
bit 0 is zero.

Job queue
---------

The queue is 16 entries deep, and an item is accepted only while it holds at
most 8. Behind an acceptance there are at most six items in flight plus the
new one, each pushes at most one job, and only the new one can be a marker,
which pushes two (CLOSE(TRUNCATED) and APPLY). The 8 free entries therefore
always take what the pipeline still holds, so the queue never overflows. The
decoder's own job queue is sized for the worst case of the load, so this queue
only covers its ready latency. A decoder that holds ``ready`` low holds the
framer's input, which loses nothing.

A BLOCK job must be taken by the decoder before the framer writes that half
again. The checker asserts it, and also that a half is read only between its
BLOCK job and the next write to it.

Latency for D_APPLY
-------------------

The detector ahead emits at most one symbol every 81 cycles. The framer takes
a symbol from its input to its tail in at most 40 cycles, and a symbol waits
for at most the item in service, another 32 cycles. The framer's share of the
latency that D_APPLY covers is therefore at most 72 cycles, plus about 15 cycles for each
marker of another channel that is ahead of the symbol. If the input were ever
bunched, the bound would grow to 32 cycles for each symbol ahead.

Settled here
------------

These points are not fixed by the specification and were settled in this
unit.

* Jobs carry the stamp of the symbol that made them. CLOSE(TRUNCATED) and the
  APPLY marker carry the marker's stamp. The APPLY item has job field
  JOB_OPEN, which the decoder ignores.
* A fade onset is a PAYLOAD symbol with ``present`` low whose fade run was 0,
  so the first payload symbol counts when it is low.
* THR values from 17 to 31 and rails of −64 are computed exactly, although
  admission and the detector never produce them.
* A channel that no marker has cleared since reset reads as idle, because the
  state RAM is not reset. The first marker after reset therefore never sends
  CLOSE(TRUNCATED).
* Commit hold. The framer copies ``park.commit_stamp`` while ``park.req`` is
  high and keeps the commit until the channel's marker has passed the tail.
  Control drops the request when a flush replaces a commit, but symbols
  stamped between the commit and the flush may still be on their way, and the
  specification arms them. A request that is still high after the marker is
  ignored until it has been seen low, so symbols behind the marker never arm
  on an old commit.

Verification
------------

The testbench (dv/tb/frm) drives soft-symbol streams on every channel and
checks every job, every deinterleaver word that its decoder model reads, the
feedback after every symbol, park reports and fade onsets against a
behavioural reference of the framer rules written in the testbench. Its
shadow server, park control and decoder run with random grants, latencies
and ready. The phases are:

* clean bursts with the postamble at each window offset, a missing or late
  postamble, long and short fades and errors in the sync word and postamble,
  with the smallest legal block (6 × 6 with a 32-symbol postamble and W = 4)
  on channel 0 and 16 × 16 blocks on channel 1, each checked against the end
  cause the burst was built for;
* a flush right behind a completed block, with the decoder held until the
  restarted channel has pushed its first block, which must go to the other
  half (both halves, on the first and last channel, with the smallest and
  the largest blocks before and after the flush);
* flushes in and out of bursts, commits that arm in the prefix or on the last
  sync symbol (the channel must not park while ``present`` is high), and a
  flush that replaces a commit, with the request dropped at once or held;
* random traffic with errors, fades, markers and commits, a slow decoder and
  bunched items of one channel;
* sync words that start right at a restart, so that the correlation window
  reaches back before it;
* a reset in mid-traffic, with markers waiting at the first cycle after it;
* with ``+vectors=FILE``, a case written by the bit-exact model's framer
  (dv/tb/frm/frm_vectors.py, stored in dv/tests/cases/frm_model), whose jobs and
  block contents are compared with the model's;
* on its own (``+case=unloaded_set``), a present symbol on the last channel
  ahead of its first marker, whose power-up set has a 4-symbol sync word,
  then the clean bursts.

Results
~~~~~~~

==================================================  ==========  ==========================
run                                                 seeds       result
==================================================  ==========  ==========================
Verilator, random initial state, 8 channels         1, 2, 3     pass, about 105,000 checks
simulator, random start state, 8 channels           1 to 12     pass, 91,000 to 114,000 checks
simulator, random start state, 48 channels          21, 22      pass, about 505,000 checks
model vectors (24 bursts, 65 jobs)                  every run   all jobs and blocks match
``unloaded_set``, both simulators                   1           pass, 24,902 checks
==================================================  ==========  ==========================

Twenty one-line faults were put by hand into a copy of the RTL, and seed 1
fails on every one of them: the postamble window, the fade limit, the channel
interlock, the history fill, the stale request, the commit hold, the fade
onset, the fade tag, a correlation sign, the detection rule, the live flag,
the queue reserve, parking with ``present`` high, the one-block rule, the
MAX_BLOCKS end, the top threshold bit, the history pointer, the half toggle,
the epoch toggle and CLOSE(TRUNCATED). The history fill, the commit hold, the
queue reserve, the one-block rule and the top threshold bit first survived,
and the restart, flush, stalled decoder, early postamble and THR = 16 cases
were added for them. The flush case behind a queued block fails on seeds 1
to 3 against a framer that returns the half to 0 at every marker: the
restarted channel writes the queued half (``a_half_taken``), its BLOCK names
the wrong half and the decoder reads a corrupted block.

Line coverage of the unit's RTL over seeds 1 to 3 is 100% (the unit part of
``make coverage``). Synthesis of the large build alone, by the project's
synthesis script with the project's SDC at the slow corner, meets 16.28 ns
with 2.84 ns to spare by the layout estimate (25,263 cells, 5,760 of them
flops). The latest path runs from the correlator's result register into the
job queue.
