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
- `make pnr` lays out each unit, checks the layout figures and proves each
  routed netlist equal to its RTL (see Layout below). It runs outside CI.
- `make gate` runs the synthesized small build on the top-level case `single`
  and starts it from unknown values in the simulator to check that every
  control output is known after reset.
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
| synthesis, large build, IHP SG13G2 slow corner, 61.44 MHz | worst setup slack +0.19 ns, no failing endpoint | `make synth` |
| layout of the units, routed, DRC, setup and hold at both corners | see Layout below | `make pnr-check` |
| routed netlist equal to its RTL | see Layout below | `make pnr-eq` |
| synthesized small build on the top-level case `single` | passes (1,199,636 cycles) | `make gate` |
| synthesized small build from unknown values, control outputs known after reset | fails, `m_axis_tlast` stays unknown (known issues) | `make gate` |

Synthesis of the large build (`make synth`) gives 249,999 cells, macros
included, and an area of 13.6 mm². Hold is not timed by synthesis, and neither
is the reset input (see Layout). The SRAM macros are:

| macro | count |
|---|---|
| RM_IHPSG13_2P_64x32_c2 | 27 |
| RM_IHPSG13_2P_1024x16_c2_bm_bist | 24 |
| RM_IHPSG13_1P_4096x8_c3_bm_bist | 10 |
| RM_IHPSG13_2P_512x16_c2_bm_bist | 10 |
| RM_IHPSG13_1P_64x64_c2_bm_bist | 6 |
| RM_IHPSG13_2P_512x32_c2_bm_bist | 6 |
| RM_IHPSG13_2P_64x22_c2 | 5 |
| RM_IHPSG13_2P_256x16_c2_bm_bist | 2 |
| RM_IHPSG13_2P_256x32_c2_bm_bist | 2 |
| RM_IHPSG13_1P_1024x32_c2_bm_bist | 1 |
| RM_IHPSG13_1P_256x48_c2_bm_bist | 1 |

The worst paths all run from the APB address to the register read data in
control:

| endpoint | start point | logic levels | slack (ns) |
|---|---|---|---|
| u_ctrl.u_regs.done_rdata[10] | paddr[9] | 30 | +0.19 |
| u_ctrl.u_regs.done_rdata[30] | paddr[9] | 29 | +0.24 |
| u_ctrl.u_regs.done_rdata[28] | paddr[9] | 30 | +0.26 |

The first synthesis missed the clock by 5.43 ns; the paths were shortened in
the RTL by pipelining in two rounds. The only timing exception is the one on
the reset input, described under Layout.

Receiver figures so far come from the floating-point model only
(`python3 -m rdm_model.ber` with `PYTHONPATH=dv/model`, under the fading test
conditions of doc/test_conditions.rst): at 9,600 sym/s and 11 dB, BER 3.6e-3
and 5.4e-3 on two seeds of 20,160 bits under fading, 0 errors in AWGN, and
no false alarm in 100,000 symbols of noise. The fixed-point design matches the
bit-exact model on every top-level case, but the targets of the requirements
have not been measured on the design yet (see the known issues).

## Layout

The large build is over the 40,000-cell limit for a single layout, so
`make pnr` lays it out unit by unit, on IHP SG13G2 at 61.44 MHz with the slow
(1.08 V, 125 °C) and fast (1.32 V, −40 °C) corners. Every unit uses the same
flow settings (syn/config.mk) and the same constraints (syn/rdm_top.sdc). Each
unit is synthesized alone behind a wrapper in syn/wrap/ that brings its
interfaces out as flat ports, then placed and routed by OpenROAD-flow-scripts
from that netlist.

- The ports keep the top level's budget: 6.5 ns of input and output delay in
  the 16.276 ns period, with a separate minimum delay (0.8 ns in, −0.3 ns
  out) on every port.
- The reset input is a false path in synthesis, floorplan and placement,
  because it is one unbuffered net to every register until placement buffers
  it. The exception is removed before clock tree synthesis
  (syn/reset_timing.tcl), so the reset is timed like any input at sign-off.
- The SRAM macros bring VDD!, VDDARRAY! and VSS! up as Metal4 bars. Metal5
  stripes across each macro join the bars and meet the core grid's TopMetal1
  stripes (syn/pdn.tcl). Hold is repaired to a margin of 0.2 ns.
- The units run at the large build's 48 channels, with two exceptions.
  rdm_ctrl has 70,000 cells at 48 channels and is laid out at the small
  build. rdm_chan has 44,000 cells at 48 channels and 52,000 at 8, where its
  RAMs fall below the macro size and become flops, so it is laid out at 32
  channels (37,000 cells).

`make pnr-check` (syn/check_pnr.py) reads the reports of every unit and fails
on a missing figure, an unrouted net or a wiring fault, a router DRC
violation, or a negative worst setup or hold slack at either corner. Slacks
are after extraction of the routed layout. `make pnr-eq` proves each routed
netlist equal to the unit's RTL. Each unit was laid out on three cores
(`PNR_CORES=3`) in 20 to 40 minutes, and none stopped at global routing.

| unit | channels | cells | die side (µm) | setup slow | hold slow | setup fast | hold fast | DRC | equivalence | RTL of |
|---|---|---|---|---|---|---|---|---|---|---|
| rdm_ddet | 48 | 13,656 | 1,415 | +2.430 | +0.331 | +2.687 | +0.143 | 0 | proved | f229505 |
| rdm_dec | 48 | 16,413 | 1,417 | +2.487 | +0.375 | +2.712 | +0.109 | 0 | no answer in 1,800 s | 81f73e1 |
| rdm_tim | 48 | 26,047 | 1,420 | +1.332 | +0.418 | +2.229 | +0.160 | 0 | not run | f229505 |
| rdm_pwr | 48 | 25,853 | 1,202 | +1.678 | +0.328 | +2.377 | +0.185 | 0 | no answer in 1,800 s | 81f73e1 |
| rdm_frm | 48 | 25,217 | 3,722 | +0.695 | +0.156 | +1.947 | +0.057 | 0 | no answer in 1,800 s | 81f73e1 |
| rdm_out | 48 | 31,746 | 2,625 | +3.703 | +0.350 | +6.965 | +0.139 | 0 | not run | 95b0637, changed since |
| rdm_chan | 32 | 37,048 | 2,604 | +5.478 | +0.309 | +7.794 | +0.128 | 0 | not finished | 95b0637 |
| rdm_ctrl | 8 | 33,970 | 1,336 | +1.786 | +0.391 | +2.417 | +0.163 | 0 | not finished | f229505 |

Slacks are in ns. Every unit has every net routed and no wiring fault. The
last column gives the commit whose RTL was laid out. The RTL of rdm_out has
changed since, and its layout on this tree has not been run. An equivalence
that is not finished was stopped before the checker's budget ran out.

## Known issues

The failing tests that CI reports as known are listed, with their reasons,
in dv/known_issues.txt. The other open points are these.

- BER target missed in the floating-point model: 3.6e-3 and 5.4e-3 at 11 dB
  under the fading test conditions, against 1e-3. The design follows the same
  algorithms, so it is expected to miss as well.
- The receiver targets (BER, fixed against float within 0.3 dB, preamble
  detection, false alarms, fade recovery) have no make target on the design
  yet; only the model figures above exist.
- After the reset, `m_axis_tlast` is unknown until the first word leaves
  the output queue, because it comes straight from a data register of the
  queue that has no reset (`rdm_out_fifo` stage 0). `make gate` fails on it.
- Equivalence of the routed netlists is proved for rdm_ddet only. For rdm_dec,
  rdm_tim (on its earlier RTL), rdm_pwr and rdm_frm the checker gave no answer
  within its 1,800 s budget. It reports registers that the reset leaves unset
  (RAM read data and interface samples with no reset), registers that
  synthesis proved constant or merged, and points that depend on an x of the
  RTL. The proofs of rdm_chan and rdm_ctrl were stopped unfinished, and those
  of rdm_tim on this tree and of rdm_out were not run.
- rdm_out was laid out from RTL that has changed since (95b0637).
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
  across resets, line and branch coverage.
- Mutants: m14 and m23 survive and are waived (each changes the reset value
  of a flag that no output can see), m17 is proved equivalent with
  `dv/mutants/equiv.sh`, and m27 survives without a test or proof (the
  framer reads the RAM that it changes at most every other cycle).
