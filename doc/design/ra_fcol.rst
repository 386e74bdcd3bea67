Frame collector and frame store
===============================

The frame collector (rdm_ra_fcol) turns the channelizer's item stream into
frames and writes them into the frame store (rdm_ra_fbuf). The store gives
the SIC engine one read and one write port on the bank of the frame in SIC.
Both units are sized by NUM_CAR alone.

Collector pipeline
------------------

The collector takes one item a cycle with ``in.ready`` high in every cycle out
of reset. An item never waits, so nothing downstream can stall the
channelizer.

=====  ===============================================================
stage  work
=====  ===============================================================
0      take the item, extend its stamp to 32 bits with ``mark.count``,
       register a mark's stamp and the offset of every carrier
1      start, continue, end or drop the frame of every carrier; the write
       request of the item's carrier; hand-over and drop slots; load the
       start stamp of a mark from the cycle before
2      round and saturate both rails by the frame's shift, drive
       ``wr``, ``store_sat`` and ``frame.done``
=====  ===============================================================

Every carrier has its own stage 1 logic with its own 32-bit start comparator,
so the decision takes no carrier mux. At most one carrier writes in a cycle,
and the write request is an AND-OR of the carriers. The flush of a carrier
acts in stage 1 before the item of the same cycle.

No port feeds a 32-bit adder or comparator in the cycle it arrives:

* The stamp of an item is extended as its 16-bit stamp under the high half
  of ``mark.count``, less one where the item's stamp is above the low half of
  the count. The high half less one is formed beside that compare, so no
  carry chain follows it.
* A mark is registered before its start is formed. In the mark's cycle the
  collector takes ``mark.stamp``, and every enabled carrier takes its offset
  from the active set. In the next cycle the carrier loads the sum into its
  start stamp and its start decision ignores the start being replaced.

The second point relies on the channelizer's latency. The item at stage 1 in
the cycle after a mark was presented with the mark, and the channelizer never
presents a DATA item of the marked sample or a later one in the mark's cycle.
That item therefore cannot meet the new start, frames start on the same items
as with the mark taken at once, and the checker asserts it.

The frame position is kept as three counters: the address, the sample within
the slot and the slot. The frame ends when the sample reaches 4·L_S − 1 in
slot N_S − 1, so no multiplier is needed for the frame length.

``cfg.collecting[c]`` is the carrier's in-collection flag ORed with "an item
of the carrier is in stage 1". The second term covers the cycle of a frame's
first sample, in which the flag is still low, so control never changes the
set that the snapshot takes.

Control also gets the flag alone (``cfg.in_collection[c]``) and the 32-bit
stamp of the carrier's last stored sample (``cfg.last_stamp[c]``), which is
loaded at every write request of the carrier outside reset. A commit that saw a frame in
collection injects its marker from that stamp.

Per-carrier state
-----------------

================================  ========  ===================================
state                             bits      use
================================  ========  ===================================
latched start, valid              33        next frame's start stamp
mark offset, mark taken           25        start of a mark, a cycle late
frame number                      16        given to the next frame started
retune pending, in collection     2
stamp of the last stored sample   32        control's injection sample
address, sample, slot, bank       28        frame position
last sample, last slot, shift     18        taken from the set at the start
banks held by SEQ, last handed    3         bank choice
snapshot and number, per bank     2 × 203   hand-over outputs
hand-over flag and bank           2
drop queue                        4 × 20    events in frame order
================================  ========  ===================================

The snapshot is kept per bank and not per carrier. The hand-over outputs
(``done_cfg``, ``done_number``) come from the bank just handed over, and that
copy cannot change until the sequencer returns the bank. A copy per carrier
would be overwritten when the next frame starts, which can happen in the
cycle after the last sample of the previous one. The carriers share one
32-bit register for the stamp of a mark. At NUM_CAR = 4 the collector
synthesizes to 2,816 registers (``make pnr-synth-ra_fcol``), most of them
the snapshots.

Banks and hand-over
-------------------

The collector keeps its own view of which banks the sequencer holds. A bank
is counted as held from the stage 1 decision of its frame's last sample, two
cycles before ``frame.done``, until the cycle after ``frame.release_bank``. A
frame starts in the bank not handed over most recently, or in the other bank
if the sequencer still holds that one, and is DROPPED only when both are
held. With the sequencer returning frames in order, the collector alternates
between the two banks.

``frame.done`` comes in the same cycle as the frame's last write at the store,
three cycles after the last item was presented.

Drop events
-----------

A carrier can drop the frame in collection (CUT or SHORT) and the frame it
starts (RETUNE or DROPPED) in one cycle, for example a SHORT whose restart is
dropped as RETUNE, and a flush one cycle later can cut that new frame as
well. Each carrier therefore queues its events in a queue of four, in frame
order, and a round robin over the carriers sends one event a cycle. Up to
three events of a carrier can wait, so an event leaves within 3·NUM_CAR + 2
cycles. The queue cannot overflow, because after those three events the
carrier has no frame in collection until its next item, and the channelizer
gives at most one DATA item per FIR job of at least 17 cycles. The checker
asserts that no event is lost.

Frame store
-----------

Each bank is one rdm_ram_2p of 8,192 × 24 bits. The wrapper tiles it with
eight RM_IHPSG13_2P_1024x32 macros, the smallest total area of the kit's
two-port macros for this shape, and leaves 8 bits of every word unused.

=======  =====  =======  ==============
build    banks  macros   macro area
=======  =====  =======  ==============
large    8      64       16.9 mm²
small    2      16       4.2 mm²
=======  =====  =======  ==============

The frame store is therefore most of the random-access block's area. A single
port per bank is not enough, because the canceller reads and writes its bank
in the same cycle.

Bank b of carrier c is RAM 2c + b. A RAM takes the collector's write when
``wr.car`` and ``wr.bank`` name it, and the SIC write otherwise. The two never
meet, which the checker asserts.

Every bank has its own copy of the SIC read address, held at zero while
another bank is selected. With one shared address the served port's mux drove
the address pins of all 64 macros from one gate, which synthesis leaves
unbuffered, and that net missed the clock by 4.2 ns. Each copy now drives the
eight macros of its bank.

SIC read path
-------------

=====  ===============================================================
cycle  work
=====  ===============================================================
t      mux the port of ``sel.user``, test 0 ≤ a < ``sel.length``, gate
       the address to the selected bank, read the RAM only when the
       address is inside the frame
t + 1  RAM data, bank mux, zero when the address was outside, register
t + 2  ``rd_data`` from the register (FS_RD_LAT = 2)
=====  ===============================================================

The RAM read enable is off for an address outside the frame, so the zero does
not depend on what the RAM holds there. Reads never wrap into the frame.
``rd_data`` goes to all three ports, and only the user that issued the read
takes it.

Worst cases
-----------

======================================================  ====================
item                                                    cycles
======================================================  ====================
items taken                                             1 a cycle
item presented to its write at the store                3
last item presented to ``frame.done``                   3
item or flush to its drop event                         2 to 3·NUM_CAR + 2
SIC read latency                                        2
SIC reads and writes                                    1 each a cycle
======================================================  ====================

Synthesis of each unit alone at NUM_CAR = 4 against the slow corner and a
16.276 ns clock (``make pnr-synth-ra_fcol``) leaves the collector 2.72 ns of
slack at 13,805 cells. Its latest path runs from the ``mark.count`` input,
which carries the ports' 6.5 ns input delay, through the stamp extension to
the stage 1 stamp. The store meets the clock, and its latest path runs from
``sel.user`` to the macro read enable.

Checks
------

The bound checkers assert the handshakes and invariants below, and both units
pass Verilator -Wall, slang and the elaboration check alone at NUM_CAR = 4
and 1.

* collector: ready out of reset, items only for built carriers, no DATA item
  presented with a mark at or after the start that the mark sets, the set of
  a carrier stable while it is collecting, every stored sample inside a frame
  in collection, the last stamp equal to the extended stamp of the last
  stored sample and changed only by a store, a bank never written while the
  sequencer holds it, never handed over twice, returned only when held, the
  writes of a frame at consecutive addresses of one bank, the hand-over with
  the frame's last write and the snapshot taken at its first, the frame
  number stepping at every start, every frame started handed over or
  dropped exactly once and in order, and no drop event lost;
* store: only the selected user active, no writes from the detector or the
  demodulator, a valid selection and frame length, SIC writes inside the
  frame, the collector and SIC never on one bank, no read of the word being
  written, reads only of words written since reset, and every read checked
  against a word-level reference of all banks, with zero outside the frame.

The collector's unit testbench (dv/tb/ra_fcol, and dv/tb/ra_fcol_small at
one carrier) checks every output in every cycle against a model of the
collector's ports and is the only simulation that reaches a DROPPED frame
(random-access test plan, Frame collector testbench).
