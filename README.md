# Raichur-DEMOD

Raichur-DEMOD is a multichannel FDMA burst demodulator for trellis-coded
8-DPSK, written in SystemVerilog. It takes one 614.4 kS/s complex baseband
stream, splits it into up to 48 channels (8 in the small build) at 2,400,
4,800 or 9,600 symbols per second, and delivers each channel's decoded bursts
on an AXI4-Stream. It is configured over APB, and a channel can be
reconfigured while the others carry traffic without any change to their
output.

```
 s_axis ─► CHAN ─► PWR ─► TIM ─► DDET ─► FRM ─► DEC ─► OUT ─► m_axis
 (I/Q)   NCO,CIC,  radio-  timing  Doppler  corr,   TCM    page
          FIR      meter   Farrow  PMF,DD   deintl  Viterbi pool
                             ▲               │
                             └── burst state ┘
 APB ─► CTRL: registers, shadow store, apply sequencer, admission, counters, irq
```

## Features

- Time-shared channelizer: CORDIC mixer with a 32-bit NCO per channel, order-4
  decimate-by-8 CIC, 64-tap polyphase FIR to 4 samples per symbol with two
  MAC lanes, 8 coefficient banks with bank locking.
- Radiometer with detect and fade thresholds and hysteresis.
- Square-law timing wave, random-walk loop with acquisition and tracking
  steps and fade-driven N, cubic Farrow interpolation at 1/32 symbol.
- Feed-forward Doppler estimate, pseudo-matched filter, differential
  detection with residual Doppler removal, 7-bit soft symbols.
- Power-gated sync correlation, postamble search in a window, censoring,
  run-time R×C deinterleaver, end causes NORMAL, NO_POSTAMBLE, LOST and
  TRUNCATED.
- 16-state rate-2/3 TCM Viterbi decoder with erasures and a 3-bit quality
  per output word.
- Per-channel shadow configuration applied at the channel's next idle point
  or at once on a flush, admission by rate units and page quotas, a shared
  output page pool with whole-burst drops at a stalled sink, per-channel and
  global counters, and an interrupt.

The specification is doc/specification.rst, the ports and registers are in
doc/interface.rst, and the software register header is include/rdm_regs.h.
Unit design notes are in doc/design/, the test plan in doc/test_plan.rst and
the design review in doc/design_review.rst.

## Builds

| parameter | large | small |
|---|---|---|
| channel contexts | 48 | 8 |
| rate budget (units of 2,400 sym/s) | 96 | 16 |
| output pool (32-bit words) | 8,192 | 2,048 |

The file lists are rtl/rdm_large.f and rtl/rdm_small.f. Simulation also
needs the SRAM macro models in dv/macros/macros.f.

## Building and testing

The build needs Verilator 5.052, slang, Python 3.11 with NumPy, SciPy and
pytest, and the IHP SG13G2 PDK under `PDK_ROOT`. The simulator, synthesis,
layout and equivalence tools, their versions and the step each one runs are
listed in tools/README.rst.

The test command is `bash .ci/run`, which installs the Python packages and
runs `make -k lint test elab mutants-ci`.

- `make lint` runs Verilator `-Wall` and slang on each shipped build. The
  waivers and their reasons are in rtl/lint/.
- `make test` runs every testbench in dv/tb/ in both simulators on the seeds
  in its test.cfg, the model self-checks in dv/model/, and the top-level
  cases of dv/top/ in both builds against the bit-exact model.
- `make top-long` and `make top-review-long` run the longer top-level cases
  (48 channels, mixed rates, every shape).
- `make elab` has synthesis read each build and refuse latches,
  combinational loops, and undriven or multiply driven nets.
- `make synth` synthesizes and times the large build at 61.44 MHz at the slow
  corner, with reports in build/synth/.
- `make mutants` runs the deliberate test bugs of dv/mutants/mutants.tsv,
  each on a copy of the tree; `mutants-ci` runs those of the units listed in
  dv/mutants/units_ci.txt.

Each step ends with `N passed, N failed`. A failure listed with its reason in
dv/known_issues.txt is reported but does not fail the build.

## Measured results

All figures come from runs of this tree. The test counts are those of the last
`bash .ci/run`, which took about 19 minutes on 8 cores; the synthesis figures
are from `make synth`.

| what | result | measured by |
|---|---|---|
| unit testbenches, both simulators, fixed seeds | 42 of 42 runs pass | `make test` |
| top level against the bit-exact model, both builds | 53 of 54 cases pass, the other is a listed known issue | `make test` |
| model self-checks (encoder, decoder, transmitter, both receivers) | 138 of 138 pass | `make test` |
| lint, both builds | 12 of 12 pass | `make lint` |
| elaboration check, both builds | 6 of 6 pass | `make elab` |
| deliberate test bugs killed | 26 of 30 (see the known issues for the other 4) | `make mutants` |
| synthesis, large build, IHP SG13G2 slow corner, 61.44 MHz | worst setup slack +0.29 ns, no failing endpoint | `make synth` |

Synthesis of the large build (`make synth`) gives 247,115 cells, macros
included, and an area of 13.5 mm². Hold is not timed by synthesis. The SRAM
macros are:

| macro | count |
|---|---|
| RM_IHPSG13_2P_1024x16_c2_bm_bist | 24 |
| RM_IHPSG13_2P_64x32_c2 | 26 |
| RM_IHPSG13_1P_4096x8_c3_bm_bist | 10 |
| RM_IHPSG13_2P_512x16_c2_bm_bist | 10 |
| RM_IHPSG13_1P_64x64_c2_bm_bist | 6 |
| RM_IHPSG13_2P_512x32_c2_bm_bist | 6 |
| RM_IHPSG13_2P_64x22_c2 | 5 |
| RM_IHPSG13_2P_256x16_c2_bm_bist | 2 |
| RM_IHPSG13_2P_256x32_c2_bm_bist | 2 |
| RM_IHPSG13_1P_1024x32_c2_bm_bist | 1 |
| RM_IHPSG13_1P_256x48_c2_bm_bist | 1 |

The worst paths all lie in the Doppler detector's averaging datapath:

| endpoint | start point | slack (ns) |
|---|---|---|
| u_ddet.z_i[36] | u_ddet.prod[0][1] | +0.29 |
| u_ddet.zdiff_q_q[34] | u_ddet.state[0] | +0.49 |
| u_ddet.zmag_i_q[37] | u_ddet.zavg_i[0] | +0.54 |

The first synthesis missed the clock by 5.43 ns; the paths were shortened in
the RTL by pipelining in two rounds, with no timing exception.

Receiver figures so far come from the floating-point model only
(`python3 -m rdm_model.ber` with `PYTHONPATH=dv/model`, under the fading test
conditions of doc/test_conditions.rst): at 9,600 sym/s and 11 dB, BER 3.6e-3
and 5.4e-3 on two seeds of 20,160 bits under fading, 0 errors in AWGN, and
no false alarm in 100,000 symbols of noise. The fixed-point design matches the
bit-exact model on every top-level case, but the targets of the requirements
have not been measured on the design yet (see the known issues).

## Known issues

The failing tests that CI reports as known are listed, with their reasons,
in dv/known_issues.txt. The other open points are these.

- BER target missed in the floating-point model: 3.6e-3 and 5.4e-3 at 11 dB
  under the fading test conditions, against 1e-3. The design follows the same
  algorithms, so it is expected to miss as well.
- The receiver targets (BER, fixed against float within 0.3 dB, preamble
  detection, false alarms, fade recovery) have no make target on the design
  yet; only the model figures above exist.
- Setup timing closes in synthesis with only 0.29 ns to spare, on wire loads
  estimated from the area. Hold, layout (`make pnr`) and equivalence are not
  run.
- The formal proofs (`make formal`, about 16 minutes, not in CI) found two
  faults in control: a park report that meets a refused FLUSH command is lost,
  so the channel never applies its commit; and a park report in the first
  cycle of an accepted FLUSH access is taken, so the channel gets two markers.
  Both need a park report and a FLUSH of the same channel within a cycle of
  each other. Three more control properties are undecided after 900 s.
- A burst 20 dB weaker that follows a strong burst on the same channel
  within about 30 symbols is missed, because `present` does not fall between
  them and the acquisition clear never happens
  (`review_weak_after_strong_close`).
- A 30 dB fade that starts inside the sync word still opens the burst (the
  radiometer lags about 11 symbols), and the burst decodes with many errors,
  every word carrying the fade tag.
- At 2,400 sym/s the 64-tap FIR reaches only 24 dB of stopband, so a
  neighbour 20 dB stronger at the closest legal spacing leaves about −11.5 dB
  of interference (doc/test_conditions.rst).
- The bit-exact model applies a FLUSH that replaces a waiting commit with the
  flush's own fields instead of the frozen set. The top-level scenarios avoid
  the case.
- Counter events arriving every cycle can be lost in control; events are
  spaced in every test.
- `bash .ci/run` takes about 19 minutes on 8 cores, above the ten-minute aim
  for CI at this stage; the top-level share is most of it.
- Not built yet: top-level reset in mid-traffic, top-level drops at a stalled
  sink (the output testbench covers them at unit level), counter checks
  across resets, line and branch coverage, `make pnr`.
- Mutants: m14 and m23 survive and are waived (each changes the reset value
  of a flag that no output can see), m17 is proved equivalent with
  `dv/mutants/equiv.sh`, and m27 survives without a test or proof (the
  framer reads the RAM that it changes at most every other cycle).
