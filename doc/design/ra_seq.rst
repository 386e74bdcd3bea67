SIC sequencer
=============

The sequencer is one engine that runs a turn at a time, plus a small set of
flops per carrier that hold the frames it owns. A turn copies the served
carrier's frame state into the engine's context registers, runs the slot visit
through the detector, the demodulator, the acceptor and the canceller, writes
the dirty bits back and decides the next slot. The units run strictly one
after the other, so the engine only starts requests and waits for done
pulses.

Engine
------

=============  ===============================================================
state          work
=============  ===============================================================
E_PICK         round-robin pick among carriers with a frame in SIC
E_LOAD         bank, next slot, pass, number and snapshot into the context
E_TURN         frame length N_S·L_S·4, flush check, dirty bit cleared,
               ``frame_start`` at the frame's first visit
E_DET          visit request held until taken
E_DET_WAIT     ``visit.done``, candidates registered
E_ACC_START    ``acc.start`` for the candidate, the port passes to DEM
E_DEM          demodulator request held until taken
E_DEM_WAIT     both ``dem.done`` and ``acc.result`` seen, in either order
E_CAN          canceller request held until taken
E_CAN_WAIT     ``can.done``, touched slots ORed into the dirty bits
E_NEXT         second candidate or end of the visit
E_STEP_END     next slot, new pass, or the frame's end status
E_END          report and bank return (registered, one cycle later)
=============  ===============================================================

The frame length is a 5 × 12 bit product taken once per turn. The next slot is
a priority encoder over the 16 dirty bits, masked above the visited slot. The
round-robin pick compares each carrier's distance from the last carrier served,
so it never indexes an array with a variable, which keeps the one-carrier build
free of out-of-range reads.

The SIC port's user changes only when a phase starts: DET at E_TURN, DEM at
E_ACC_START and CAN when E_DEM_WAIT goes to E_CAN. The demodulator keeps the
port until its done pulse even when the acceptor's result comes first.

Storage
-------

==================  ======================  =====================================
store               size (4 carriers)       contents
==================  ======================  =====================================
frame snapshots     8 × 187 bits            configuration by carrier and bank
frame numbers       8 × 16 bits             by carrier and bank
frame state         4 × 57 bits             dirty bits, pass, next slot, counts
bank flags          4 × 7 bits              held, flushed, active, waiting, bank
context             about 330 bits          the served frame and its candidates
==================  ======================  =====================================

Everything is in flops. Snapshots and numbers are kept by bank, because the
frame in SIC and the waiting frame of a carrier always sit in different banks.
Hand-over and frame end of one carrier can meet in one cycle. The entering
frame is then taken from the hand-over when nothing waits, and from the other
bank otherwise.

Worst case
----------

The sequencer's own cycles in a turn are the states other than the waits,
plus the cycle that ends each wait. The smoke bench measured at most 25 per
turn with two candidates, both accepted and cancelled, against the budget of
256. The frame bound of the specification follows from the unit budgets and
the round robin, which the checker asserts for every frame.

Timing
------

Synthesis of the sequencer alone at NUM_CAR = 4, at the slow corner with the
top level's constraints, met the 61.44 MHz clock with 5.4 ns of slack in
about 186,000 µm² of cells. The longest paths start at the canceller's touch
flags, which arrive 6.5 ns into the cycle by those constraints.

Checker
-------

rdm_ra_seq_chk asserts the request handshakes, one owner of the SIC port and a
select port that names it and stays stable through the phase, done pulses only
from a busy unit, one judged candidate before the next start, cancellation
only after OK, bank ownership against the collector's hand-overs, one report
per bank return, and the frame bound and the round robin per carrier.

Verification
------------

There is no unit testbench. A smoke bench (not in the tree) drove both the
sequencer and the acceptor with behavioural stubs and a frame reference written
from the specification, which runs every frame alone and must match the
visits, passes and counts of the interleaved run.

==========================================  ============================
run                                         result
==========================================  ============================
NUM_CAR = 4, seeds 1 to 5, 160 frames each  pass
NUM_CAR = 4, sink stalls, flushes, fast     pass
NUM_CAR = 1, plain, flushes, sink stalls    pass
the simulator, NUM_CAR = 1 and 4            pass
==========================================  ============================

The runs reached waiting frames, flushed waiting frames, capped frames,
duplicates, header failures and twin cancellations. Three planted faults (a
port user switched early, a frame that never ends, a result before the replay
ends) were each caught by an assertion. Reset in mid-traffic was not run
here and is left to the top-level tests.
