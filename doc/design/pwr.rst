Power and fade detector
=======================

The power detector is a four-stage pipeline that takes one 4-sps sample a
cycle from any channel. Each sample reads the channel's radiometer state and
thresholds, squares and sums its rails, updates the leaky average, applies the
thresholds with hysteresis and finds the level exponent.

Pipeline
--------

=====  ==========================================================
stage  work
=====  ==========================================================
0      accept, read state and thresholds (RAM output registered)
1      I² and Q² into registers
2      energy sum
3      leaky average p, context data arrives
4      thresholds, level exponent, state write back, queue push
=====  ==========================================================

A sample whose channel is still in stages 1 to 4 waits at the input, so the
read in stage 0 always sees the state written by the sample ahead of it.
Back-to-back samples of one channel therefore take five cycles each, which is
far inside the load: the whole block carries at most 921,600 samples a second
at 4 sps, about 1.5% of the cycles.

Context stores
--------------

=============  =============  ========================================
store          size           contents
=============  =============  ========================================
state          NUM_CH × 33    p and ``present``
thresholds     NUM_CH × 64    DET_THR and FADE_THR of the active set
=============  =============  ========================================

Markers
-------

An APPLY marker waits at the input until the pipeline is empty, reads
SH_DET_THR and SH_FADE_THR of its channel through the shadow read port, writes
them with a cleared state and then leaves in order. The pipeline drain and the
two reads take under 20 cycles when the shadow port is free.

Queues and latency
------------------

The output queue holds 8 items. A sample is taken only when the queue has room
for it and for every sample already in the pipeline, so it cannot overflow
and backpressure from timing recovery simply holds the input. The unit adds 5
cycles to the latency that D_APPLY must cover, plus its queue when timing
recovery is slow.
