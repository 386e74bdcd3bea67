Acceptor
========

The acceptor takes the decoder's items for one candidate, judges the burst two
cycles after its CLOSE and, when it is accepted, replays it to the output unit
from its own registers. It holds one burst at a time, because the sequencer
starts the next candidate only after the result and after the cancellation
that uses the burst's bits.

Collection and judgement
------------------------

=========  ====================================================================
cycle      work
=========  ====================================================================
OPEN       bit store, fade and mismatch flags, CRC register and item count
           cleared
PAY        two bits stored at 2t, CRC advanced by two bits, last 16 bits
           shifted into the CRC field register
CLOSE      CRC zero, header check and the 32 key comparisons registered
+1         outcome by priority (CRC, header, duplicate), table entry written
           on OK, replay started or failure result issued
+2         failure result
=========  ====================================================================

The CRC field is kept in a shift register as it arrives, so the key never
needs a variable-position read of the bit store. The header check uses only
the registered bit store and the candidate's context, and the duplicate check
selects the carrier's table with a loop over constant indices before the 32
comparators, so only one table is compared.

Replay
------

The replay is a counter over OPEN, the 32 info items, the payload items and
CLOSE, which loads one output register whenever it is empty or taken. The
payload item is a 128-way selection of the bit store and the two flag vectors.
The output register holds its item while ``ready`` is low, so no item is lost
or repeated. The result follows in the cycle after CLOSE is taken.

Storage
-------

====================  ======================  =================================
store                 size (4 carriers)       contents
====================  ======================  =================================
bit store             256 bits                payload bit b in bit b
flags                 2 × 128 bits            fade and mismatch per PAY item
resolved tables       4 × 32 × 32 bits        header and CRC field
table valid, count    4 × (32 + 6) bits       entries in use
context               about 110 bits          candidate, geometry, info fields
====================  ======================  =================================

The tables take about 4,100 flops in the large build and 1,060 in the small
one, which matches the plan's estimate. They are kept in flops because all 32
entries of a carrier are compared in one cycle.

Worst case
----------

With a ready output unit the result comes R·C + 35 cycles after the decoder's
CLOSE for an accepted burst and 2 cycles after it for a failed one, measured in
the smoke bench, against the budget of R·C + 128. rdm_out never holds ``ready``
low out of reset, so the replay always runs at one item a cycle. The checker
asserts the budget with the output unit's stall cycles taken out.

Synthesis of the acceptor alone at NUM_CAR = 4, at the slow corner with the
top level's constraints, met the 61.44 MHz clock with 5.0 ns of slack in
about 420,000 µm² of cells, most of it the resolved tables.

Checker
-------

rdm_ra_acc_chk asserts that decoder items arrive only inside a candidate, in
OPEN, PAY, CLOSE order, with R·C − 2 PAY items that fit the bit store. On the
output it asserts the handshake, the replay shape (OPEN, R·C + 30 PAY items,
CLOSE with cause NORMAL) and the carrier in ``hdr.ch``. It also asserts one
result per start, OK only after the replay, no item for a failed burst, a twin
only with OK and never equal to the own slot, the event matching the result,
and at most 32 table entries per carrier.

Points settled here
-------------------

* The header check also requires SLOT_LO < N_S with two replicas, so a twin
  outside the frame is never handed to the canceller or marked dirty.
* A 33rd accepted burst in a frame is delivered and cancelled but not entered
  in the table.
* Replayed items carry the frame number in ``hdr.stamp``.

The smoke runs are listed in the sequencer's note, because one bench covered
both units.
