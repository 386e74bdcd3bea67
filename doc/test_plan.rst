Test plan
=========

Every feature is checked against the bit-exact model or an independent
implementation in a testbench. Unit testbenches cover the hardest units
(channelizer, decoder, output with the apply sequencer). The other units are
covered by lighter unit tests and by the top-level harness, which runs
``rdm_top`` from model-generated cases and compares every channel's bursts
word by word.

Features and tests
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - feature
     - test
     - checks
   * - RAM wrappers, flops and macros
     - ``ram_1p``, ``ram_2p``
     - random access against a reference array at flop and macro sizes
   * - NCO, CORDIC mixer, CIC, FIR at each rate
     - ``chan``
     - mixer, CIC and FIR outputs against the model, aligned restarts,
       S_min spacing, live frequency change, coefficient access
   * - radiometer, thresholds, hysteresis, level exponent
     - ``top_*``
     - bursts against the model
   * - timing wave, vote gate, random walk, Farrow, F rule
     - ``tim``, ``top_*``
     - symbols against an independent reference; bursts against the model
   * - Doppler estimate, pseudo-matched filter, differential detection
     - ``top_*``
     - bursts against the model
   * - correlators, censoring, deinterleaver, end causes, parking
     - ``frm``, ``top_*``
     - jobs, causes and park reports against an independent reference
   * - Viterbi decoder, erasures, quality
     - ``dec``
     - decoder items against the model for every R and C limit
   * - output pool, quotas, drops, status word, AXI4-Stream
     - ``ctrl_out``
     - bursts against the testbench scoreboard under random and stalled TREADY
   * - APB, shadow set, apply handshake, admission, bank locks, counters, irq
     - ``ctrl_out``
     - register behaviour and apply timing against the interface document
   * - end to end, one channel at each rate, both builds
     - ``top_single_*``
     - every burst bit-exact against the model with random TREADY
   * - many channels, isolation, reconfiguration, reset, fades
     - planned
     - see the known issues in the README

Cover points
------------

* Every end cause on every build (NORMAL, NO_POSTAMBLE, LOST, TRUNCATED).
* Postamble found at each offset 0 to W.
* Shapes R·C = 16 and 256, R = 1, C = 1, R = 16, C = 16.
* Apply paths: commit on an enabled channel, commit on a disabled channel,
  flush in IDLE, flush in WAIT_IDLE, late park report.
* Every APB error case.
* TREADY held low long enough to drop a burst, and released.
* Timing steps across a sample boundary in both directions (3 and 5 samples).
* N reaching N_MAX in a fade and returning to N_TRACK.
* Park with ``present`` low after a commit that landed inside a sync word.
* Sample spacing at S_min and input overrun below it.
