Random-access demodulator test plan
===================================

The random-access demodulator is checked against one transaction-level model,
written from its specification without reference to the RTL. The model is
bit-exact per frame: it runs the channelizer of each carrier, cuts the
carrier's output into frames as the frame collector does, and then runs the
SIC steps of every collected frame in the sequencer's order, with the
detector, front end, demodulator, decoder, acceptor and canceller at the
specification's word widths. Its output is the packet stream of each carrier
and the counters and last-frame registers after the run.

Every top-level case is scored twice. The harness compares the design's
packets with the model's, word for word, and the case generator compares the
model's deliveries with the bursts that were sent. A case whose model run
misses a burst that it must deliver, or delivers one that was never sent,
fails at generation, so the top-level test fails with it.

Model
-----

The model lives in the ``rdm_model.ra.fixed`` package, one module per unit.

===============  ==============================================================
module           contents
===============  ==============================================================
config           the carrier set (``ra_cfg_t``), shadow words and candidates
fcol             frame marks, start stamps, numbering, storage shift, SHORT
                 and RETUNE frames
seq              slot order, passes and the frame status
det              matched filter, differential correlation, candidates
front            de-rotation, matched filter and cubic interpolation
dem              soft symbols and the decoder's row order
acc              CRC, header check, resolved table, info words and replay
can              burst symbols, re-estimation, gain track, regeneration
out              packets through the demodulator's output packing
receiver         the SIC steps of one frame
chain            channelizer and collector of a carrier, then every frame
admit            host view of control: apply states, admission, bounds, pool
                 sum, STATE and QUOTA words
timeline         a carrier under a sequence of commits and flushes: markers,
                 RETUNE, CUT and SHORT frames, frame numbers, the counters,
                 LAST_FRAME and the interrupt causes
vectors          expected values for the detector and canceller testbenches
===============  ==============================================================

The channelizer and the decoder are the demodulator's own models, imported
unchanged. The model takes every bank back from the sequencer in time, so it
never produces a DROPPED frame. The cases keep their sample spacing at or
above the minimum that the specification gives for that (Minimum sample
spacing), so the design must not drop one either. The one case below that
minimum accepts any frame as dropped and checks only what stays certain.

Host events are placed so that their outcome does not depend on cycle timing.
The harness makes an access between two input samples, and the model takes
an event made before the last stored sample of the frame in collection as
meeting that frame. A commit then waits for the frame's end, and when it
changes a channelizer field its injection sample is 128 input samples after
that last stored sample. A commit made while no frame is in collection
applies at once, and so does a flush, which cuts the frame in collection.
Both inject at the next input sample. The collector is done with a frame at most
66·NUM_CAR + 50 cycles after its last sample, which is under 32 input samples
at every spacing the cases use, so the model refuses an event within 32
input samples after a frame's first or last sample, and a commit before the
injection sample of a marker of the carrier that is still due. A flush made
then waits for that marker and injects at the next input sample, because the
marker issues in the sweep of its own sample and that sweep has issued before
the next sample is accepted. A flush that
can meet a frame in SIC gives that frame one alternative per step it may end
after (flushed after 0, 1, .. steps, flushed in its last step, or not
flushed at all), and the harness keeps the alternatives that agree with every
packet and register it sees.

Model tests
-----------

The model tests run in ``make test`` with the other model self-checks.

* Unit checks: burst symbols against the transmitter model, the rotation by
  a phase index, the vectoring CORDIC, the acceptor's outcome order and
  header rules, the full resolved table, the packet layout, the collector's
  RETUNE, SHORT and numbering rules and its storage rounding, and the slot
  order with revisits and the I_MAX cap.
* Control checks: the bound and spacing examples of the specification, the
  W4 refusal by the active bound, every geometry rule alone, and the largest
  admitted I_MAX of the worst load.
* Timeline checks: one commit agrees with the chain model, a commit of
  SIC-only fields loses no frame while a bank change drops one as RETUNE, a
  commit inside a frame waits for its end, a retune inside a frame injects
  128 input samples after its last stored sample and gives the packets of a
  commit made at that sample, a retune made before a frame's last stored
  sample waits for it while one 32 samples after its end does not, an event
  just after a frame's first sample is refused, a flush that takes over a
  waiting retune injects at its own sample, a flush made while the marker of
  a waiting retune is due injects at the sample after that marker, a flush
  cuts the frame in collection and offers every step of the frame in SIC,
  and a disabled carrier holds its frame number at zero.
* Receiver checks on stored frames: a clean lone burst is delivered once,
  both replicas are cancelled and the residual is below −25 dB of the burst;
  a collision 10 dB apart delivers both bursts, the stronger first; twin
  cancellation frees a burst that collided in both its slots; noise alone
  delivers nothing in one pass; a flush ends SIC after the current step.
* A lone burst through the channelizer and collector, from the 614.4 kS/s
  input to the packet, with the RETUNE frame and the counters.
* The canceller vectors agree with the detector and only touch their spans.

Top-level cases
---------------

Every case commits its carriers before the first sample. The first mark
therefore starts the frame that the enabling commit drops as RETUNE, and the
traffic is in the frames that follow. The closing register reads after the
drain check every counter of each carrier, LAST_FRAME, LAST_COUNTS, STATE,
QUOTA, BOUND, IRQ_STATUS, SAMPLE_COUNT and OVERRUN_COUNT. TREADY is random at
50%, and the design starts from random flop and RAM contents.

=============  ======  ===========================================================
case           builds  stimulus and what it checks
=============  ======  ===========================================================
lone_2400      both    one burst at 2,400 sym/s, one replica
lone_4800      both    one burst at 4,800 sym/s, one replica
lone_9600      both    one burst at 9,600 sym/s, two replicas, the twin cancelled
strong_weak    both    two bursts of one replica in one slot, the stronger 15 dB
                       above, Eb/N0 of the weaker 14 dB; both delivered
twin_frees     both    a burst collides in both its slots and is freed by the
                       twins of two bursts decoded in clean slots (review W3)
close_pair     both    two bursts 0.2 symbol and 0.025·Rs apart, 15 dB between
                       them; both delivered (review W3)
noise          both    eight slots of noise alone; no packet, no candidate
edges_full     both    N_S·L_S = 2,048, bursts at δ = −G in slot 0 and at δ = +G
                       in slot 15 with their twins (review W5)
edges_short    both    the same at N_S = 4, L_S = 64 (review W5)
rows_16        both    R = 16, C = 4 (review W2)
largest_block  both    R = 14, C = 8, the largest block of a 128-symbol slot
                       (review W2)
long_offset    both    three frames with O larger than the free part of the mark
                       period; every frame resolved (review W1)
all_carriers   large   four carriers at three rates at once
=============  ======  ===========================================================

Cases are written by ``dv/ra_top/cases.py`` into the build folder and run by
the harness ``dv/ra_top/harness.cpp`` with the rules of
``dv/ra_top/ra_top.mk``. A case folder holds the input with its marks, one APB
program per build, the expected packets of each carrier, the sample spacing
of each build and the drain time. ``truth.txt`` lists the bursts sent and the
model's frame outcomes.

The harness builds of the top-level cases bind the checkers of the block's
own units and of the units that it reuses (channelizer, decoder and output
unit), with every assertion on. A failing assertion stops the run and fails
the case. The decoder's check that its sink is always ready holds here too,
because the acceptor is ready whenever the decoder has an item for it.


Host-driven cases
-----------------

These cases are written by ``dv/ra_top/host.py`` and listed in
``dv/ra_top/ra_top_host.mk``. Each one drives registers at given input
samples and reads counters, LAST_FRAME, LAST_COUNTS, STATE, QUOTA, BOUND,
PAGES_USED and IRQ_STATUS against the model, during the run where the model
can state them and after the drain. Besides the case formats above, the
harness takes a reset schedule (``resets.txt``), a sink stall schedule
(``stall.txt``), reads with alternatives, reads checked against the packets
received, sums of reads, the ``irq`` level, idle cycles, writes that present
an input sample in a given cycle of their own access, waits on a named signal
of the design and timed groups of accesses (see below).

==============  ======  ================================================================
case            builds  stimulus and what it checks
==============  ======  ================================================================
apb_rules       both    every PSLVERR case of the interface document (unmapped words,
                        strobes, read-only registers, refused COMMAND words, shadow
                        writes in PENDING, locked banks) and every admission rule, each
                        with the nearest admitted set accepted; the W4 active bound at
                        the limit and one under it, a FLUSH not held to it, the pool sum
                        (review W4, W8)
counters_irq    both    counters, LAST_FRAME, IRQ_STATUS and ``irq`` at quiet points
                        between frames, counter clears by writes and W1C clears; one
                        burst sent with a bad CRC
sic_commit      both    a commit of I_MAX, threshold, SEG, shift and quota between
                        frames; no frame lost (review W7)
retune          both    a commit of frequency and bank; exactly the first frame under
                        it is RETUNE (review W7)
commit_inside   both    a commit during collection; STATE shows PENDING and the set
                        applies from the next frame
commit_retune   both    a commit of frequency and bank during collection; the frame
_inside                 finishes under the old set, the next one is RETUNE, and the one
                        after it is resolved with the channelizer restarted 128 input
                        samples after the last sample of the frame in collection
inject_inside   both    a commit of frequency and bank in the middle of a frame at 4,800
_4800                   sym/s; the frame after the RETUNE frame is resolved with the
                        channelizer restarted 128 input samples after the last stored
                        sample of the frame in collection, which keeps the output grid
                        of the frames before, and its info word 1 shows the grid
inject_inside   both    the same at 2,400 sym/s
_2400
inject_last     both    the same at 9,600 sym/s with the commit made in the last sample
                        interval before the frame's last stored sample
inject_back     both    the same at 9,600 sym/s with the next frame back to back, so that
                        it starts between the apply and the injection sample; that frame
                        is RETUNE and the one after it is on the old grid
inject_after    both    a commit of frequency and bank at 9,600 sym/s 40 input samples
                        after a frame's last stored sample, half an item off the grid;
                        the injection sample is the first one after the apply, so the
                        later frames are on a grid moved by half an item
inject_idle     both    the same at 4,800 sym/s in the middle of the gap between frames
inject_flush    both    a commit of frequency and bank in the middle of a frame at 9,600
                        sym/s, taken over by a FLUSH later in that frame, half an item
                        off the grid; the frame is CUT and the injection sample is the
                        first one after the flush
inject_edge     both    a commit of frequency and bank at 9,600 sym/s 128 input samples
_prev                   after a frame's last stored sample e, with no frame in
                        collection; sample e + 128 is accepted one cycle before the
                        apply cycle, so the injection sample is e + 129
inject_edge     both    the same with sample e + 128 accepted in the apply cycle; the
_same                   injection sample is e + 128
inject_edge     both    the same with sample e + 128 accepted one cycle after the apply
_next                   cycle; the injection sample is e + 128
inject_edge     both    a commit of frequency and bank in the middle of a frame at 9,600
_wait                   sym/s; the injection sample is e + 128, and an injection at
                        e + 127 or e + 129 would change the packets
flush_due       both    a commit of frequency and bank waits for a frame without bursts
_before                 and injects at I = e + 128; a FLUSH of another frequency and
                        bank, whose first possible apply cycle is one cycle before
                        sample I is accepted, waits for the commit's marker and injects
                        at I + 1; the frame after the RETUNE frame shows both restarts
flush_due_same  both    the same with that apply cycle the one in which sample I is
                        accepted
flush_due       both    the same with it one cycle after that one
_after
flush_collect   both    a FLUSH late in a frame's collection; the frame is CUT, the
                        frames before and after are resolved
flush_sic       both    a FLUSH 40 input samples after a frame's hand-over; the frame
                        ends after some step, its packets are a prefix at a step boundary
flush_can       large   the same flush, armed before the hand-over and written in the
                        cycle after the canceller's first write to the bank (the frame
                        store's canceller port), while samples keep coming; probe build
flush_dec       large   the same flush written after the demodulator's ``done``, while
                        the decoder runs; probe build
frame_short     both    a mark period one input sample short of a frame (no frame lost,
                        because items come every 8·D input samples), then one item and
                        one sample short, which gives SHORT (review W1)
frame_edge      both    OFFSET 0 and three frames whose mark + OFFSET falls exactly on an
_zero                   item's stamp, one input sample before it and one after it; the
                        first two start at that item and the third at the next one
header_errors   both    a bad CRC, a replica count against the set, the own slot
                        missing, a twin outside the frame and a twin equal to the own
                        slot; four HEADER and one CRC outcome at least
duplicate       both    two copies of one burst whose twin cancellation misses, so the
                        second decode is a DUP
sink_stall      both    a quota of one page and a sink stalled over two frames; packets
                        are lost whole, the next one carries the flag, BURSTS and
                        SINK_DROPS add up and the cancellations are unchanged
saturation      both    storage shift 0 at -12 dBFS; stored samples saturate and the
                        bursts still decode
sub_saturation  both    two bursts near full scale in one slot at storage shift 0, one
                        with a clean twin; the twin's cancellation saturates the
                        subtraction where the two were in antiphase, the other burst is
                        decoded from the saturated residual, and SATURATIONS and
                        IRQ_STATUS.SATURATION count both kinds
isolation_base  large   four carriers with traffic and no host activity
isolation       large   the same samples, with random commits, retunes, flushes,
_touch                  disables and coefficient writes on carriers 1 to 3; carrier 0
                        must match the model and deliver exactly the packets of the base
                        run (``ra_top_isolation_same_large``)
isolation       large   the same pair with every quota at one page and the sink stalled
_stall_base,            from the first traffic frame to the last sample; carrier 0 keeps
isolation               the same packets and loses the same ones in both runs
_stall_touch            (``ra_top_isolation_stall_same_large``)
reset_traffic   both    reset while a frame is collected, an ID read and a marked sample
                        in the first cycle after it; packets before the reset are a
                        prefix of the model's, and the block set up again resolves the
                        frames that follow
reset_short     both    reset_traffic with a reset of one cycle, the shortest legal
                        one, with every checker on
soak_1          both    random sets, loads, SIC-only commits, retunes and flushes on
                        every carrier of the build, against the model of each carrier
                        alone
worst_load_ci   large   four carriers at 9,600 sym/s with N_S = 5, L_S = 48, R·C = 32
                        and I_MAX = 4, whose bound is 99.7% of the frame period, at 100
                        cycles a sample; peeling chains (see worst_load) keep every
                        pass decoding; the probe build times every frame in SIC against
                        the bound
counter_edges   both    SAMPLE_COUNT, FRAMES_DROPPED, BURSTS and FRAMES read and cleared
_ports                  with the access phase in the cycle before, of and after the cycle
                        their event is seen at the ports (a sample, the sink's last word
                        of a packet, ``irq`` with one cause enabled); the RETUNE frame and
                        five flushed frames give the drops
counter_edges   large   CANDIDATES, ERRORS, CANCELLATIONS and SATURATIONS read and
_control                cleared with the access phase in the cycle before, of and after
                        the cycle their event reaches control, timed on
                        ``evt.accept_valid``, ``evt.cancel_valid`` and
                        ``evt.store_sat_valid``; probe build
counter_edges   both    SINK_DROPS read and cleared around the cycle ``irq`` shows
_sink                   BURST_DROPPED, with a quota of one page and the sink stalled over
                        five frames; BURSTS and SINK_DROPS closed against the packets
                        received
counter_edges   large   DUPLICATES read and cleared around ``evt.accept_valid`` of a DUP
_duplicates             outcome, from two copies of a burst whose twin cancellation
                        misses, two pairs a frame; probe build
==============  ======  ================================================================

Each inject case fails at generation unless the model's packets change when
the injection sample moves to the other side of the rule, onto the grid for
the cases of the first sample after the apply and two input samples after
the frame's last stored sample for those of the 128-sample rule. The cases
from inject_inside_4800 to inject_flush place the command between input
samples, before the last stored sample is accepted or 32 input samples or
more after it.

The inject_edge and flush_due cases place a command against one input sample
to the cycle. The harness presents that sample itself during the COMMAND or
just after it, and fails the run unless PREADY comes in the seventh cycle of
the access phase. A commit can apply from the cycle after PREADY and a flush
from the cycle after its pulse. The samples are 64 cycles apart, so no item
of the carrier reaches the collector within 20 cycles of that cycle (an item
comes at least 65 cycles after its sample) and a marker slot falls in the
sweep of its own sample. Every one of these cases fails at generation unless
an injection one input sample away gives other packets, and the flush_due
cases also unless a flush that did not wait gives other packets. The
frame_edge cases fail at generation unless the frame starts moved by one
input sample either way give other packets. To see that the runs can fail, we
ran inject_edge_same, flush_due_same and frame_edge_zero in both builds
against the packets of a model with the injection one sample later, with the
flush injecting at the commit's sample, and with every start one sample
later, and each run failed on info word 1 of one packet.

The counter edge cases pin the counter rules of the interface document
(Counters) at the cycle in which an event reaches control. A read whose
access phase starts in that cycle returns the count before the event, a read
one cycle later the count after it, and a clear in that cycle leaves the
count at 1. Each covered counter is read three times and cleared three times,
each clear followed by a read of the result, and the closing reads after the
drain check every count. The accesses are placed by timed groups. A group's
first access phase starts a given number of cycles after its reference: a
sample presented, the sink taking the last word of a packet, the rise of
``irq`` with one cause enabled, or a signal of the probe build. A group may
have to start before its reference, so the harness forks a copy of itself
that runs on alone to the reference and reports its cycle, and the run then
checks that the reference came in that cycle. Groups on one sample form a
chain, each armed when the one before it ends, and the generator takes the
order of the events from the model (each judged burst, then the copies
cancelled for it). To see that the cases can fail, we moved the expected edge
one cycle later and then one cycle earlier in the generator, and
counter_edges_ports and counter_edges_control failed on every counter they
cover, on reads and on clears.

The peeling chains of the worst-load cases are built so that every pass has
work. Burst p of a chain sits in slots s and s − 1, and its lower copy
collides at equal power and timing with burst p + 1, which can therefore only
be decoded in the pass after burst p is cancelled. A burst with a wrong CRC
blocks the lowest slot of the chain. With G = 0 and L_sync + R·C = L_S every
cancellation also dirties both neighbours of each copy.

Long cases, run by ``make ra-long``:

==============  ======  ================================================================
case            builds  stimulus and what it checks
==============  ======  ================================================================
time_sharing    large   four carriers at 9,600 sym/s with N_S = 2, L_S = 128, R·C = 112
                        and I_MAX = 8 (the largest admitted), two bursts 15 dB apart in
                        both slots of every frame; the probe build measures every frame
                        from its hand-over to its report against the bound
worst_load      large   four carriers at 9,600 sym/s with N_S = 16, L_S = 128, R·C = 112
                        and I_MAX = 8, three frames back to back at 84 cycles a sample,
                        each with a chain of eight bursts and one of six, so that every
                        frame runs all eight passes; no frame dropped and every frame
                        timed in SIC against its bound on the probe build
                        (``make ra-worst-load``)
w4_transition   large   from 7 slots of 128 symbols (bound 598,528 cycles) to 2 slots of
                        48 symbols (period 614,400 cycles) at 100 cycles a sample; no
                        frame dropped (review W4)
dropped_frames  large   the worst_load traffic at the channelizer's minimum spacing of
                        20 cycles, below the SIC minimum; every frame delivered whole or
                        not at all, FRAMES plus FRAMES_DROPPED equal the frames started,
                        and every frame timed in SIC on the probe build
frame_edge      large   OFFSET 2^24 − 1 (the largest) on carriers 0 to 2, whose
_max                    channelizers restart one input sample apart, so that one mark
                        puts mark + OFFSET exactly on an item of carrier 0, one input
                        sample before one of carrier 1 and one after one of carrier 2;
                        16.8 million input samples at 20 cycles a sample
soak_2 .. 41    both    the soak on more seeds and more frames
==============  ======  ================================================================

Cover intent of the host-driven cases: every apply state seen in STATE, a
marker waiting in DRAINING and PENDING, each refusal reason, every frame
status but DROPPED (which the design reaches only when its steps are far
slower than their budgets), each acceptor outcome, a dropped packet with its
flag, a storage and a subtraction saturation, a reset with a packet in
flight, and a flush in each part of a step.

Cases for cover points
----------------------

These host-driven cases are written by ``dv/ra_top/reach.py`` and listed in
``dv/ra_top/reach.mk``. Each one is built to reach cover points that no other
case reaches, and is checked against the model like the cases above.

==============  ======  ================================================================
case            builds  stimulus and what it checks
==============  ======  ================================================================
flush_train     both    a FLUSH every 2 input samples over 400 samples from 40 samples
                        after a frame's hand-over, so that flushes meet the frame's
                        first step while the canceller rewrites the bank; the frame ends
                        after that step, and the later flushes find it marked or gone
flush_queued    large   carrier 1 hands over a frame 16 input samples before carrier 0
                        and its first step runs a cancellation; carrier 0 is flushed
                        while it waits for its first turn and leaves SIC as FLUSHED with
                        no pass
flush_pending   both    a commit in the middle of a frame's collection waits in PENDING,
                        and a FLUSH 256 samples later takes it over; the frame is CUT and
                        the new set applies at once
capped          both    I_MAX = 1 with a burst in each frame; the cancellation marks its
                        own slot again, so every traffic frame ends CAPPED
two_decoded     both    two bursts in slot 1 at δ = −G and +G, the later one 6 dB
                        stronger; the weaker burst's sync word lies before the stronger
                        burst, so the detector gives both as candidates of one visit, and
                        the stronger one's cancellation clears the weaker one's payload
                        for the second; the generator draws again until the model decodes
                        both in that visit
==============  ======  ================================================================

Frame collector testbench
-------------------------

The collector has a testbench of its own, because no traffic at the top-level
ports reaches its DROPPED frame (see Open points). The bench drives
``rdm_ra_fcol`` at NUM_CAR = 4 (dv/tb/ra_fcol) and at the small build's
NUM_CAR = 1 (dv/tb/ra_fcol_small) with the channelizer's item stream, the
frame marks and sample count, the active sets with their retune and flush
pulses, and the sequencer's side of the bank hand-over. Its reference model
(``tb_ra_fcol_pkg``) is written from the specification (Frame collector, and
Control on commits, flushes, retunes and marks) and takes one step a cycle at
the unit's ports. The bound checker is on in every run, and the design
starts from random flop contents.

The model takes these timings from the specification and the unit's design
note:

* an item presented in cycle t is at the start decision in cycle t + 1, and
  its write, with its ``store_sat`` and a hand-over it completes, is at the
  store port in cycle t + 3;
* a flush or retune of cycle t acts on the decision of that cycle, before
  the item, and a mark of cycle t is in force for decisions from t + 1 on;
* a bank counts as held from the decision of its frame's last sample, and a
  bank returned in cycle t can take a frame decided in t + 1;
* a drop event leaves 2 to 3·NUM_CAR + 2 cycles after its item or flush.

In every cycle the bench compares each write (carrier, bank, address and
stored word), ``store_sat``, ``frame.done`` with its bank, number and
snapshot, ``cfg.collecting``, ``cfg.in_collection`` and ``in.ready`` with the
model, and ``cfg.last_stamp`` once the carrier has stored a sample since
reset, because no reset value is given for it. Drop events are matched in
frame order per carrier, with status, number and latency. Apart from the
model, the bench keeps the sequencer's own view of the banks and fails a write
to a bank that the sequencer holds and a hand-over of a bank that it still
holds.

The stimulus follows the rules that the other units keep:

* Each carrier's DATA items lie on a grid of its own step (1, 2 or 4 input
  samples) and carry random samples, at full scale, within 12 bits or at the
  rails. Items are at least 17 cycles apart, as the channelizer's FIR jobs
  are, and 1 to 3 cycles apart only where drop events are few, because that
  spacing is what bounds their queue. APPLY items are mixed in.
* The sample count advances at random and waits while a carrier's items
  trail it by more than a set lag, at most 24,000 samples. Marks fall on
  the item grid at a set period.
* A set changes only after a cycle with ``collecting`` low, as control
  changes it, and a change of a channelizer field comes with a retune
  pulse.
* The sequencer takes every hand-over and returns each bank after a random
  hold, oldest first or, at a set rate, newest first. A case can make it
  keep a carrier's banks.
* A reset of 1 to 4 cycles comes in traffic, with a mark, a flush of every
  carrier and random retunes in the first cycle after it and an item in the
  second (``in.ready`` is low in the first). One reset in the ``reset`` case
  falls on the cycle in which a sample of a frame in collection is at its
  start decision.

Each named case runs alone on seed 1, and seeds 1 to 4 (1 and 2 at one
carrier) run the random mix. A case fails when it does not reach the events
it is written for.

=============  ================================================================
case           stimulus and what it checks
=============  ================================================================
back_to_back   a mark period of exactly one frame, items 1 to 3 cycles apart,
               banks back within 300 cycles; ten frames started a carrier, the
               banks alternate
dropped        carrier 0's banks kept over five frames, so its frames are
               DROPPED, then returned newest first, so a frame takes the bank
               that is not preferred, then returned in the cycle of a frame's
               start decision (the frame is DROPPED) and in the cycle before
               (it is collected), then kept again and returned after up to two
               frames; three DROPPED frames at least, and frames handed over
               after them
short          a mark period one item shorter than a frame (SHORT at the last
               sample), one input sample longer (no SHORT), half a frame, and
               one frame again
flush          flushes in the middle of a frame, with its last sample, with its
               first sample (the frame is collected) and right after it, at
               random and between frames
retune         commits of frequency and bank, retunes with a frame's first
               sample, at random and on the restart of SHORT frames; a carrier
               disabled (its number held at zero) and enabled again
long_offset    offsets longer than the free part of a mark period of 9/8 of a
               frame; every frame collected and none SHORT (review W1)
mark_at_start  a mark with the item that meets a carrier's latched start, four
               times a carrier, items 1 to 3 cycles apart; the mark replaces
               the start, that item starts nothing and a later item meets the
               new one
full_bank      one carrier at N_S = 16, L_S = 128, so a frame fills its bank to
               the last address
saturation     storage shifts 0, 15 and others with samples at the rails
wrap           the sample count crosses 2^32, items trail it by up to 24,000
               samples and full-size frames fill the mark period
reset          five resets in traffic as above
seeds 1 to 4   eight phases of random geometry (N_S·L_S up to 128), step,
               spacing, lag, hold times (a third of the phases keep banks for
               two frames), mark period (in a fifth of the phases shorter
               than the longest frame),
               commits, flushes, retunes, APPLY items and one reset
=============  ================================================================

``make test TESTS="ra_fcol ra_fcol_small"`` makes the 28 runs in both
simulators, and all 56 results pass. To see that the checks
can fail, we changed the model in 13 places, one at a time (the output
latency, the rounding, the bank choice, a returned bank serving the decision
of its own cycle, no DROPPED frame, no CUT frame, no SHORT frame, no retune,
``collecting`` without the item term, the number of a disabled carrier, marks
on a disabled carrier, the stamp extension and the last stamp), and each
change failed the case written for it in the simulator.

Coverage
--------

``make coverage`` measures line and branch coverage of the block's own RTL
(``rtl/ra_*`` and ``rtl/common/rdm_ra_*``) in sections ``ra_large`` and
``ra_small``, apart from the demodulator's sections. The units that the block
reuses (channelizer, decoder, output unit, RAM wrappers) are measured in the
demodulator's sections. Every CI run of the top-level cases above takes an
instrumented harness (``BUILD_cov``), and the runs of the ra_det, ra_can,
ra_fcol and ra_fcol_small testbenches are merged into both sections. The cover
points are the cover properties of the modules
``dv/coverage/rdm_ra_*_cov.sv``, which the instrumented harness binds into the
units and the collector's testbench into the collector, and a point passes
when a run of either build hits it.

========  ======================  ======================  ============  =================
section   lines                   branches                cover points  measured by
========  ======================  ======================  ============  =================
ra_large  2,740 of 2,788 (98.3%)  1,129 of 1,190 (94.9%)  46 of 47      ``make coverage``
ra_small  2,732 of 2,788 (98.0%)  1,117 of 1,190 (93.9%)  44 of 47      ``make coverage``
========  ======================  ======================  ============  =================

All 47 cover points are hit in one build or the other. The target is 90% of
lines and of branches in each section. The figures come from the coverage
step of CI on this tree. The close pair (a known issue) stops at generation
and writes no counts, so it is listed in dv/known_issues.txt for coverage
too.

The top-level cases take every line and branch of the collector but the one
where two drop events of one carrier meet in one cycle (a SHORT frame whose
restart is a RETUNE frame), and they never drop a frame as DROPPED. No line
or branch belongs to DROPPED alone, so only the cover point
``c_drop_dropped`` shows that it was reached. The collector benches hit that
point and take every line and branch of the collector.

The front end's table of interpolation weights is left out of the line
figures (dv/coverage/exclusions.txt), because the simulator counts the calls
of a table function but never its case items. Nothing else is excluded. The
lines and branches that stay missed fall in these groups.

* Defaults of state machines whose every state is decoded (the acceptor's
  two machines, the sequencer's engine and the register read mux). No state
  value reaches them.
* Branches on a build parameter. ``NUM_CAR > 1`` selects the carrier index
  or zero, so each build takes one side only. In the small build the
  per-carrier selects of the acceptor, sequencer, register block, shadow sets
  and admission never meet a carrier other than 0, the round robin never
  passes a carrier, and no second carrier's step can delay a frame's first
  turn, so a flush between steps and FLUSHED with no pass are met in the
  large build only.
* The waiting frame of the sequencer (see below).
* Handshakes that never wait. The sequencer asks the detector, demodulator
  and canceller only when they are idle, and the decoder and the canceller's
  front end always take a request when it comes, so the not-ready side of
  these waits is never taken.
* Limits that the traffic does not reach: the canceller's timing estimate
  at either end of the frame and its offset saturating at 16 bits, a phase
  slope with a negative real part (an offset error of more than a quarter
  turn over the lag), zero power or slope in the re-estimation, a stall of
  the regeneration's source, a subtraction that saturates, the demodulator's
  soft symbols saturating, a zero correlation sum at a candidate (an
  eligible position has a nonzero sum), a fine timing below the frame start,
  more decoder items than the payload register holds, the gain track's segment index at its last
  register, and a frame count reaching 255.

The cover modules hold these points.

=======================  ==================================================================
module                   points
=======================  ==================================================================
``rdm_ra_seq_cov``       each status of a frame that leaves SIC (DONE, CAPPED, FLUSHED),
                         FLUSHED with no pass, a step followed in the same pass and in a
                         new pass, a flush inside a step and between steps, 0, 1 and 2
                         candidates a visit, both candidates of a visit decoded, a twin
                         cancelled before and after its slot's visit in the pass, and a
                         cancellation that marks the slot before or after its own slot or
                         its twin's
``rdm_ra_fcol_cov``      a frame dropped as CUT, SHORT, RETUNE and DROPPED (the last in
                         the collector's testbench only), a stored sample that saturates
``rdm_ra_acc_cov``       each acceptor outcome (OK, CRC, HEADER, DUP)
``rdm_ra_can_cov``       a span clipped at the start and at the end of the frame
``rdm_ra_admit_cov``     each admission rule refusing an enabled set alone (a field out
                         of range, R·C under 18, a burst that does not fit its slot, a
                         quota under one packet, the pool sum, the set's own bound, the
                         active set's bound) and a disabled set admitted
``rdm_ra_regs_cov``      a COMMAND for a carrier at or above NUM_CAR (small build), with
                         both or neither bit, a COMMIT in PENDING and in DRAINING, a FLUSH
                         in PENDING and in DRAINING, a shadow write in PENDING and a
                         coefficient write to a locked bank
``rdm_ra_top_cov``       a flush of the frame in SIC while the canceller rewrites the bank
                         (its read-modify-write), a retune
=======================  ==================================================================

A DROPPED frame and a frame waiting in the sequencer both need a frame to
stay in SIC for longer than the collection of the next one. A slot of 48
symbols lasts at least 52,224 cycles at the channelizer's minimum spacing,
and only decodable bursts make a step long (the largest canceller command
takes 5,751 cycles), so no traffic the model can resolve reaches them at the
top level (see the open point on DROPPED below). The collector's testbench
holds the banks from the sequencer's side and reaches DROPPED in its
``dropped`` case and its random seeds (``c_drop_dropped``). The waiting frame
has no cover point in simulation, and the formal job's cover task reaches it
(``cover_waiting`` in formal/rdm_ra_sic_chk.sv). The rule
N_S·L_S ≤ 2,048 cannot refuse a set alone, because the ranges of N_S and L_S
already keep the product at or under 2,048, so it has no point either.

Open points
-----------

* OVERRUN_COUNT is not pinned at its cycle edges. Which sample an overrun
  loses depends on when the sweep of the sample before it has issued, and the
  specification gives that in slots, not cycles. SATURATIONS is pinned on
  stored saturations only, so a clear that meets two increments in one cycle
  is not checked.

* The close pair of review W3 is not met at the case's R·C = 40. Over seeds
  1 to 400 of the case the bit-exact model delivers both bursts in 377 draws
  and the floating-point receiver in 378 on the same stored frames, against
  the target of 99%, and seed 1 loses the weaker burst. The losses come with
  the stronger burst's refined offset error, set by the weaker burst within
  the 40 payload symbols. The case stays in the suite and fails.
* Cases still to come: a replica pair with a stronger burst 0.6 symbol away
  in the twin slot (review W3).
* Review W1 asks for SHORT at a mark period one input sample shorter than a
  frame. Stored samples come every 8·D input samples, so such a period cuts
  nothing, and frame_short needs one stored sample more to give SHORT.
* Every slot dirty in every pass is not reached. A pass visits only the slots
  that a cancellation of the pass before touched, and a burst that is first
  decodable in a later pass needs a collision slot of its own, so the 16
  slots hold two peeling chains at most. In ``make ra-worst-load`` every
  frame runs all eight passes and visits 16, 6, 6, 6, 6, 6, 5 and 3 slots in
  passes 1 to 8 (54 of the 128 visits that I_MAX·N_S allows), and
  worst_load_ci visits 5, 3, 3 and 3 of 5 slots in passes 1 to 4.
* The longest frame of ``make ra-worst-load`` left SIC 538,442 cycles after
  its hand-over, 4.9% of its bound of 10,944,512 cycles, with all four
  carriers loaded at once.
* DROPPED cannot be forced through the top-level ports. The channelizer
  takes a sample no faster than every 20 cycles with four carriers, so a
  frame of 16 slots of 128 symbols lasts at least 2,621,440 cycles. At that
  spacing the longest frame of dropped_frames left SIC 535,526 cycles after
  its hand-over (``make ra-long``), a fifth of the frame. Smaller frames
  carry less work, and nothing at the ports holds a frame in SIC (the sink
  drops whole bursts instead of stalling), so dropped_frames checks only
  that every frame is delivered whole or counted. The collector's testbench
  checks the DROPPED frame at the collector's ports (its drop event, number
  and bank choice, and the frames after it). No simulation gives control a
  drop event with status DROPPED (the other statuses reach FRAMES_DROPPED,
  LAST_FRAME and IRQ_STATUS at the top level), and none has the sequencer
  hold a frame waiting.
* The collector's testbench starts too few frames for the frame number to
  wrap at 2^16, and its items trail the sample count by at most 24,000
  samples, not the 2^15 that the stamp extension allows.
* The edge between the two injection rules is not reached. A commit
  accepted in the cycle of a frame's last sample at the collector takes the
  first-sample rule, and one accepted a cycle earlier the 128-sample rule,
  but that cycle follows the sample by the channelizer's delay, which no
  port shows. inject_last and inject_after are the nearest cases on either
  side. Each rule alone is pinned at its edges (inject_edge).
* The largest OFFSET is checked in one frame on three carriers of the large
  build only (frame_edge_max), because a frame of that offset takes 2^24
  input samples, and the small build's one carrier would need one such
  frame per edge. The case passes on this tree, and its run in
  ``make ra-long`` takes 74 minutes.
* The soak seeds 2 to 41 of ``make ra-long`` pass in both builds (80
  results). Seed 9 first drew a frame format whose commit the active bound
  refuses, and the generator now draws the format again in that case.
* The sample spacing of the small build follows the channelizer budget that
  the cases assume (four rate units a carrier), which makes its cases two to
  three times longer than on the large build.
