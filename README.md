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
  detection with residual Doppler removal. Soft symbols are normalized by a
  slow average of the level exponent, so they keep the amplitude of the
  fading, and limited to 7 bits a rail by one shift for both rails.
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
Unit design notes are in doc/design/, the test plan in doc/test_plan.rst, the
fading test conditions and receiver measurements in doc/test_conditions.rst,
and the design review in doc/design_review.rst.

## Builds

| parameter | large | small |
|---|---|---|
| channel contexts | 48 | 8 |
| rate budget (units of 2,400 sym/s) | 96 | 16 |
| output pool (32-bit words) | 8,192 | 2,048 |

The file lists are rtl/rdm_large.f and rtl/rdm_small.f. Simulation also
needs the SRAM macro models in dv/macros/macros.f.

## Building and testing

The build needs Verilator 5.052, slang, SymbiYosys with Yosys, Python 3.11
with NumPy, SciPy and pytest, and the IHP SG13G2 PDK under `PDK_ROOT`. The
simulator, synthesis, layout and equivalence tools, their versions and the
step each one runs are listed in tools/README.rst.

The test command is `bash .ci/run`, which installs the Python packages and
runs `make -k lint test elab coverage formal mutants-ci`.

- `make lint` runs Verilator `-Wall` and slang on each shipped build. The
  waivers and their reasons are in rtl/lint/.
- `make test` runs every testbench in dv/tb/ in both simulators on the seeds
  in its test.cfg, the model self-checks in dv/model/, and the top-level
  cases of dv/top/ in both builds against the bit-exact model.
- `make elab` has synthesis read each build and refuse latches,
  combinational loops, and undriven or multiply driven nets.
- `make coverage` measures line and branch coverage of the RTL and the cover
  points (dv/coverage/).
- `make formal` runs the unbounded proofs of formal/README.rst at four
  channels.
- `make mutants` runs the deliberate test bugs of dv/mutants/mutants.tsv,
  each on a copy of the tree; `mutants-ci` runs those of the units listed in
  dv/mutants/units_ci.txt, which is every unit.
- `make top-long`, `make top-review-long` and `make top-reconfig-long` run
  the longer top-level cases (48 channels, mixed rates, every shape).
- `make targets` measures the receiver targets on the design (one target
  each: `target-ber`, `target-fixed`, `target-detect`, `target-false-alarm`,
  `target-fade`).
- `make synth` synthesizes and times the large build at 61.44 MHz at the slow
  corner, with reports in build/synth/.

Each step ends with `N passed, N failed`. A failure listed with its reason in
dv/known_issues.txt is reported but does not fail the build.

## Measured results

All figures come from runs of this tree, except where a line says otherwise.

| what | result | measured by |
|---|---|---|
| unit testbenches, both simulators, fixed seeds | UNIT_RESULT | `make test` |
| top-level cases against the bit-exact model, both builds | TOP_RESULT | `make test` |
| model self-checks | MODEL_RESULT | `make test` |
| lint, both builds | LINT_RESULT | `make lint` |
| elaboration check, both builds | ELAB_RESULT | `make elab` |
| line and branch coverage | COV_RESULT | `make coverage` |
| formal proofs at 4 channels | FORMAL_RESULT | `make formal` |
| deliberate test bugs | MUTANT_RESULT | `make mutants-ci` |
| `bash .ci/run` | CI_RESULT | |

### Receiver targets

The targets are measured on the design through the top-level harness, under
the fading test conditions of doc/test_conditions.rst, at 9,600 sym/s on six
channels 100 kHz apart in the large build (seed 1). In every run the design's
bursts were equal to the bit-exact model's.

| target | requirement | result | measured by |
|---|---|---|---|
| BER at 11 dB | ≤ 1e-3 | TBER_RESULT | `make target-ber` |
| fixed-point against floating-point | ≤ 0.3 dB | TFIX_RESULT | `make target-fixed` |
| preamble detection | ≥ 99% | TDET_RESULT | `make target-detect` |
| false alarms on noise alone | ≤ 1e-4 per symbol | TFA_RESULT | `make target-false-alarm` |
| decoded bits after a 30 dB fade of 100 symbols | within 20 symbols | TFADE_RESULT | `make target-fade` |

BER is counted over the bursts that were detected, and a missed burst is
scored by the detection target. The figure with the bits of missed bursts
counted as errors is given beside it. The models give the same picture over
600 bursts a point: at 11 dB a BER of 5.0e-3 in the floating-point receiver
and 5.3e-3 in the bit-exact one, and 1e-3 at 12.79 and 12.81 dB
(doc/test_conditions.rst gives the command and where the loss lies).

### Synthesis

SYNTH_SECTION

## Known issues

The failing checks that CI reports as known are listed, with their reasons,
in dv/known_issues.txt. The other open points are these.

KNOWN_SECTION
