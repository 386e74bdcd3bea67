# Raichur-DEMOD

Raichur-DEMOD is a multichannel FDMA burst demodulator for trellis-coded
8-DPSK, written in SystemVerilog. It takes one 614.4 kS/s complex baseband
stream, splits it into up to 48 channels (8 in the small build) at 2,400,
4,800 or 9,600 symbols per second, and delivers each channel's decoded bursts
on an AXI4-Stream. It is configured over APB, and a channel can be
reconfigured while the others carry traffic without any change to their
output.

This tree is release 1.1 of the demodulator. Against release 1.0 it has a
channelizer FIR of 32·D taps that holds off a neighbour 20 dB stronger at the
legal channel spacing, a sync search that waits for a full sync word after
each close, a deinterleaver half that survives a flush, and RTL formatted and
named to the house rules. The decoder's planned second pass is not built,
because the floating-point model showed that it loses. Every feature of the
specification is in and no data corruption or hang is known. Every unit whose
netlist changed was laid out, proved and checked again (see Layout). The
receiver misses its BER target, and that and the other open points are
listed under Known issues.

The tree also holds the random-access demodulator, a second top level that
resolves colliding bursts by successive interference cancellation. It is
under development and not part of the release. What it does and what works
are given under Random-access demodulator at the end of this file.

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
  decimate-by-8 CIC, polyphase FIR to 4 samples per symbol with 32·D taps
  (256, 128 and 64 at 2,400, 4,800 and 9,600 sym/s, 8 symbols at every rate),
  four MAC lanes and a 42-bit accumulator, 8 coefficient banks of 256 taps
  with bank locking. The generated coefficient sets reject a neighbour's
  band at 2.5·Rs by about 49.5 dB.
- Radiometer with detect and fade thresholds and hysteresis.
- Square-law timing wave, random-walk loop with acquisition and tracking
  steps and fade-driven N, cubic Farrow interpolation at 1/32 symbol.
- Feed-forward Doppler estimate, pseudo-matched filter, differential
  detection with residual Doppler removal. Soft symbols are normalized by a
  slow average of the level exponent, so they keep the amplitude of the
  fading, and limited to 7 bits a rail by one shift for both rails.
- Power-gated sync correlation that needs a full sync word since the last
  close, postamble search in a window, censoring, run-time R×C
  deinterleaver, end causes NORMAL, NO_POSTAMBLE, LOST and TRUNCATED.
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

The build needs Verilator 5.052, slang, Verible, SymbiYosys with Yosys,
Python 3.11 with NumPy, SciPy and pytest, and the IHP SG13G2 PDK under
`PDK_ROOT`. The simulator, synthesis, layout and equivalence tools, their
versions and the step each one runs are listed in tools/README.rst.

The test command is `bash .ci/run`, which installs the Python packages and
runs `make -k lint test elab coverage formal mutants-ci`.

- `make lint` runs Verilator `-Wall` and slang on each shipped build. The
  waivers and their reasons are in rtl/lint/. It also fails on any
  SystemVerilog file of rtl/, dv/, formal/ and syn/ that `make format` would change.
- `make format` formats those files in place by the rules in
  rtl/lint/verible.flags. Verible releases differ in some layouts, so the
  tree is kept formatted with the build whose commit is dated 2026-06-09.
- `make test` runs every testbench in dv/tb/ in both simulators on the seeds
  in its test.cfg, the model self-checks in dv/model/, and the top-level
  cases of dv/top/ and dv/ra_top/ in both builds against the bit-exact
  models.
- `make elab` has synthesis read each build and refuse latches,
  combinational loops, and undriven or multiply driven nets.
- `make coverage` measures line and branch coverage of the RTL and the cover
  points (dv/coverage/).
- `make formal` runs the unbounded proofs of formal/README.rst at four
  channels.
- `make mutants` runs the deliberate test bugs of dv/mutants/mutants.tsv,
  each on a copy of the tree; `mutants-ci` runs those of the units listed in
  dv/mutants/units_ci.txt, which is every unit.
- `make top-long`, `make top-review-long`, `make top-reconfig-long` and
  `make top-queue-long` run the longer top-level cases (48 channels, mixed
  rates, every shape, the decoder's worst-case queue), and
  `make top-stress-long` runs the random soak on many seeds.
- `make targets` measures the receiver targets on the design (one target
  each: `target-ber`, `target-fixed`, `target-detect`, `target-false-alarm`,
  `target-fade`), and `target-adjacent` the adjacent-channel BER on the
  bit-exact model's receiver.
- `make synth` synthesizes and times the large build at 61.44 MHz at the slow
  corner, with reports in build/synth/.
- `make pnr` lays out each unit, checks the layout figures (`pnr-check`) and
  proves each routed netlist equal to its RTL (`pnr-eq`, see Layout below).
  It runs outside CI.
- `make gate` runs the synthesized small build on the top-level case `single`
  and starts it from unknown values in the simulator to check that every
  control output is known after reset. It runs outside CI.
- `make gate-ra` does the same for the random-access demodulator's small
  build, on its top-level case `lone_9600`. It runs outside CI.

Each step ends with `N passed, N failed`. A failure listed with its reason in
dv/known_issues.txt is reported but does not fail the build.

## Measured results

The release 1.1 sign-off runs were made on the demodulator RTL of this tree,
before the random-access work: layout, equivalence, `make gate`, `make
targets` and the long top-level targets. The random-access work left the
demodulator's RTL alone but for the channelizer's sweep mask, which leaves
the synthesized netlist of rdm_chan identical (compared at 32 channels), and
`make synth` and the long soak were run on this tree. The CI figures come
from one run of `bash .ci/run` on this tree, on 8 cores, with an empty HOME
and one long simulation (`ra_top_frame_edge_max_large`) running beside it.

| what | result | measured by |
|---|---|---|
| `bash .ci/run`, both blocks | 886 passed, 0 failed, 13 known issues as listed, in 45 minutes | |
| lint and formatting, both blocks and both builds | 17 of 17 pass | `make lint` |
| elaboration check, both blocks and both builds | 8 of 8 pass | `make elab` |
| unit testbenches, top-level cases of both blocks in both builds, model self-checks, target smoke runs | 656 pass, 2 known failures (the random-access close pair in both builds) | `make test` |
| line and branch coverage of the demodulator | 99.2% of lines (2,861 of 2,884) and 98.4% of branches (1,195 of 1,215) in each build, 65 of 65 cover points hit | `make coverage` |
| formal proofs: the demodulator's 22 properties at 4 channels, the random-access block's 11 at 2 carriers and its cover task | 34 of 34 pass, every property unbounded | `make formal` |
| deliberate test bugs of both blocks | 51 killed, the other 9 waived or proved equivalent (known issues) | `make mutants-ci` |
| synthesized small build on the top-level case `single` | passes (1,200,916 cycles) | `make gate` |
| synthesized small build from unknown values, control outputs known after reset | passes | `make gate` |
| long top-level cases of the demodulator (48 channels, mixed rates, every shape, isolation, the decoder's worst-case queue, review and reconfiguration cases) | 18 of 18 pass | `make top-long`, `make top-review-long`, `make top-reconfig-long`, `make top-queue-long` |
| random soak, seeds 101 to 123 in both builds (46 long cases, each run as a base and a touch run, 611 million cycles) | 138 of 138 results pass | `make top-stress-long` |

### Receiver targets

The targets are measured on the design through the top-level harness, under
the fading test conditions of doc/test_conditions.rst, at 9,600 sym/s on six
channels 100 kHz apart in the large build (seed 1). They were measured on
the release 1.1 tree with `make targets`, and they equal those of release
1.0: the 9,600 sym/s coefficient set is unchanged, and the framer's new sync
rule changed no burst of these runs. In every run the design's bursts were
equal to the bit-exact model's.

| target | requirement | result | measured by |
|---|---|---|---|
| BER at 11 dB | ≤ 1e-3 | 9.67e-3 (234 errors in 24,192 bits, 24 of 24 bursts detected), missed | `make target-ber` |
| fixed-point against floating-point | ≤ 0.3 dB | 1e-3 at 12.65 dB for the design and 12.74 dB for the floating-point receiver (−0.09 dB), met | `make target-fixed` |
| preamble detection | ≥ 99% | 300 of 300 bursts, met | `make target-detect` |
| false alarms on noise alone | ≤ 1e-4 per symbol | 0 bursts in 100,764 symbols, met | `make target-false-alarm` |
| decoded bits after a 30 dB fade of 100 symbols | within 20 symbols | bits right from 0 symbols after the fade ends, every burst NORMAL, met | `make target-fade` |

BER is counted over the bursts that were detected, and a missed burst is
scored by the detection target. The figure with the bits of missed bursts
counted as errors is given beside it. The models give the same picture over
600 bursts a point: at 11 dB a BER of 5.0e-3 in the floating-point receiver
and 5.3e-3 in the bit-exact one, and 1e-3 at 12.79 and 12.81 dB
(doc/test_conditions.rst gives the command and where the loss lies).

A weak channel between two neighbours 20 dB stronger at 2.5·Rs may have at
most 1.5 times the BER it has alone on the same noise, at the AWGN point
where it alone is near 1e-3. `make target-adjacent` measures this on the
bit-exact model's receiver, 100,800 bits a rate, seed 1, because the design
would take hours for 100,000 bits at 2,400 sym/s. The design runs the short
adjacent cases in `make test`, bit-exact against the model.

| rate | Eb/N0 | BER alone | BER with neighbours | ratio |
|---|---|---|---|---|
| 2,400 | 8.25 dB | 1.58e-3 | 1.69e-3 | 1.07, met |
| 4,800 | 8.5 dB | 1.02e-3 | 9.23e-4 | 0.90, met |
| 9,600 | 8.5 dB | 1.38e-3 | 1.13e-3 | 0.82, met |

### Synthesis

Synthesis of the large build (`make synth`, on this tree) gives 265,093
cells, macros included, and an area of 16.3 mm², with a worst setup slack of
+0.33 ns at the slow corner at 61.44 MHz and no failing endpoint. Hold is not
timed by synthesis, and neither is the reset input (see Layout). The SRAM
macros are:

| macro | count |
|---|---|
| RM_IHPSG13_2P_64x32_c2 | 27 |
| RM_IHPSG13_2P_1024x16_c2_bm_bist | 24 |
| RM_IHPSG13_2P_1024x32_c2_bm_bist | 12 |
| RM_IHPSG13_1P_4096x8_c3_bm_bist | 10 |
| RM_IHPSG13_2P_512x16_c2_bm_bist | 10 |
| RM_IHPSG13_1P_64x64_c2_bm_bist | 6 |
| RM_IHPSG13_1P_512x16_c2_bm_bist | 5 |
| RM_IHPSG13_2P_64x22_c2 | 5 |
| RM_IHPSG13_2P_256x16_c2_bm_bist | 2 |
| RM_IHPSG13_2P_512x32_c2_bm_bist | 2 |
| RM_IHPSG13_1P_1024x32_c2_bm_bist | 1 |

The FIR's delay line takes the twelve 1024×32 macros, four banks of 3,072
entries, and its coefficients the five 512×16 macros. The worst paths run
from the APB address input, with its 6.5 ns input delay, to the read data
register of control, and from the detector's Z averages to the magnitude
registers of its phase stage:

| endpoint | start point | slack (ns) |
|---|---|---|
| u_ctrl.u_regs.done_rdata[14] | paddr[11] | +0.33 |
| u_ctrl.u_regs.done_rdata[10] | paddr[11] | +0.37 |
| u_ddet.u_phase.zmag_i_q[38] | u_ddet.zavg_i[0] | +0.51 |

The only timing exception is the one on the reset input, described under
Layout.

## Layout

The large build is over the 40,000-cell limit for a single layout, so
`make pnr` lays it out unit by unit, on IHP SG13G2 at 61.44 MHz with the slow
(1.08 V, 125 °C) and fast (1.32 V, −40 °C) corners of the standard cells. The
SRAM macros have one fast view in the kit, 1.32 V and −55 °C, and the fast
corner times them with it. Every unit uses the same flow settings
(syn/config.mk) and the same constraints (syn/rdm_top.sdc), except that the
canceller's parent is given a lower core utilization for its pins (Detector
and canceller, below). Each unit is synthesized alone behind a wrapper in
syn/wrap/ that brings its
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
  stripes (syn/pdn.tcl).
- The flow repairs hold with a margin setting of 0.2 ns, which the repair
  does not always reach. Every layout has positive hold slack at both
  corners, and the smallest at the fast corner are +0.108 ns in the
  demodulator's units and +0.122 ns in the random-access units (tables
  below).
- The units run at the large build's 48 channels, with two exceptions.
  rdm_ctrl has 70,000 cells at 48 channels and is laid out at the small
  build. rdm_chan is laid out at 32 channels. With the FIR of 32·D taps it
  has 51,000 cells at 48 channels and 44,754 at 32, so it stays above
  40,000 cells at its reduced size. At 8 channels its RAMs fall below the
  macro size and become flops, which makes it larger still.

`make pnr-check` (syn/check_pnr.py) reads the reports of every unit and fails
on a missing figure, an unrouted net or a wiring fault, a router DRC
violation, or a negative worst setup or hold slack at either corner. Slacks
are after extraction of the routed layout.

For release 1.1, every unit whose synthesized netlist changed since its last
layout was laid out again from the RTL of this tree, on two cores each
(`PNR_CORES=2`), in 25 to 60 minutes on a shared machine: rdm_ctrl, rdm_out,
rdm_frm, rdm_tim and rdm_dec (rdm_dec's netlist differs from release 1.0's
only in the name of one flop). rdm_ddet and rdm_pwr synthesize from this tree
to netlists identical to those laid out for release 1.0, and rdm_chan to the
netlist laid out for it before this release, so their rows are from those
runs. `make pnr-check` passed 30 of 30 checks on the five new layouts.

| unit | channels | cells | die side (µm) | setup slow | hold slow | setup fast | hold fast | DRC | equivalence |
|---|---|---|---|---|---|---|---|---|---|
| rdm_ddet | 48 | 13,656 | 1,415 | +2.430 | +0.331 | +2.687 | +0.143 | 0 | proved (release 1.0) |
| rdm_dec | 48 | 16,413 | 1,417 | +2.487 | +0.375 | +2.712 | +0.109 | 0 | proved |
| rdm_tim | 48 | 28,777 | 1,453 | +1.018 | +0.299 | +2.102 | +0.128 | 0 | proved |
| rdm_pwr | 48 | 25,853 | 1,202 | +1.678 | +0.328 | +2.377 | +0.185 | 0 | proved (release 1.0) |
| rdm_frm | 48 | 26,295 | 3,730 | +0.252 | +0.388 | +1.745 | +0.138 | 0 | proved |
| rdm_out | 48 | 32,220 | 2,628 | +4.590 | +0.391 | +7.438 | +0.120 | 0 | proved |
| rdm_chan | 32 | 44,754 | 3,479 | +5.765 | +0.304 | +7.783 | +0.108 | 0 | proved (before release 1.1) |
| rdm_ctrl | 8 | 34,409 | 1,346 | +1.779 | +0.340 | +2.417 | +0.183 | 0 | proved |

Slacks are in ns, and every unit has every net routed and no wiring fault.
Cells are those of the unit's synthesized netlist.

`make pnr-eq` proves each routed netlist equal to the unit's RTL, in two
steps: the synthesized netlist against the RTL, then the routed netlist
against the synthesized one register by register. All eight units were
proved. The five units laid out for release 1.1 were proved on this tree
(`make pnr-eq`, 39 to 133 s each on a loaded machine). Every proof starts both designs from two
cycles of reset. Seven units also let an x of the RTL take any value. The
x comes from flop RAMs read at the word being written and from per-channel
arrays read past the last channel; that none of them reaches a port is
argued from the RTL and asserted in simulation, not proved by the checker
(tools/README.rst gives the argument unit by unit). rdm_ddet needs neither
setting.

### Random-access units

The random-access demodulator is laid out in the same way, from the same
config and constraints, behind the wrappers syn/wrap/rdm_ra_*_wrap.sv. Its
own units are taken at its large build (four carriers). The channelizer,
decoder and output stage that it reuses are laid out again under the names
ra_chan, ra_dec and ra_out, at four channels and with the demodulator's
wrappers, because their netlists there differ from the demodulator's
layouts (the decoder's job queue, for one, is sized by the channel count).
ra_chan stays at four channels with 45,891 cells, because at one channel its
delay line falls under the macro size and it grows to 70,658 cells.

We lay out only the units whose unit synthesis (`make pnr-synth-ra_UNIT`)
meets 61.44 MHz, one unit per make call on two cores (`PNR_CORES=2`).
`make pnr-synth-UNIT`, `make pnr-synth` and `make pnr` check the worst setup
slack of each unit's synthesis against its bound in syn/pnr.mk
(`pnr_synth_bound_UNIT`) and fail below it. The bound is 0 ns for every unit
but rdm_pwr and rdm_out (Known issues).

- ra_seq, ra_dec, ra_acc, ra_out and ra_chan synthesize from this tree to
  netlists identical to those laid out before the random-access units were
  pipelined, so their rows are from those runs. `make pnr-check` passed all
  36 checks of these layouts, and `make pnr-eq` proved each of them in under
  90 s.
- ra_dem, whose RTL changed, and ra_fbuf, which now meets the clock in
  synthesis (+0.56 ns), were laid out again from this tree
  (`make pnr-layout-ra_dem` and `make pnr-layout-ra_fbuf`, 10 and 13 minutes
  on a shared machine). `make pnr-check` passed all 12 checks of the two, and
  `make pnr-eq` proved both (22 s and 2 s).
- The detector's five pieces (see Detector and canceller below) were laid
  out from this tree, one at a time (`make pnr-layout-ra_det_mf` and so on,
  10 to 15 minutes each on a heavily loaded machine). `make pnr-check`
  passed all 30 checks of the five, and `make pnr-eq` proved each of them
  (2 to 23 s).
- The canceller's seven pieces were laid out from this tree in the same
  way (`make pnr-layout-ra_can` and so on, 7 to 11 minutes each).
  `make pnr-check` passed all 42 checks of the seven, and `make pnr-eq`
  proved each of them (3 to 524 s, the longest for the regenerator).
- ra_fcol and ra_ctrl register the unit inputs that feed their 32-bit
  adders, so their synthesis meets the clock (+2.72 and +1.55 ns). Both were
  laid out from this tree (`make pnr-layout-ra_fcol` and
  `make pnr-layout-ra_ctrl`, 8 and 9 minutes side by side). `make pnr-check`
  passed all 12 checks of the two, and `make pnr-eq` proved both (4 s and
  9 s).

ra_seq, ra_acc, ra_dem, ra_fbuf and the pieces of the detector and the
canceller need no setting beyond the reset, and ra_chan, ra_dec and ra_out
take the demodulator's settings for rdm_chan, rdm_dec and rdm_out
(tools/README.rst). The proof of a parent covers its own logic up to the
pins of its sub-modules, which are proved in their own runs.

| unit | size | cells | die side (µm) | setup slow | hold slow | setup fast | hold fast | DRC | equivalence |
|---|---|---|---|---|---|---|---|---|---|
| ra_fbuf | 4 carriers | 2,667 | 6,991 | +2.232 | +0.537 | +6.545 | +0.224 | 0 | proved |
| ra_seq | 4 carriers | 10,701 | 764 | +7.066 | +0.466 | +8.407 | +0.157 | 0 | proved (earlier layout) |
| ra_dec | 4 channels | 19,119 | 1,282 | +2.197 | +0.406 | +2.573 | +0.142 | 0 | proved (earlier layout) |
| ra_acc | 4 carriers | 24,525 | 1,131 | +2.354 | +0.353 | +2.651 | +0.187 | 0 | proved (earlier layout) |
| ra_dem | no parameter | 29,701 | 1,291 | +6.133 | +0.386 | +8.041 | +0.182 | 0 | proved |
| ra_out | 4 channels, 2,048 words | 29,509 | 1,728 | +5.364 | +0.434 | +7.742 | +0.125 | 0 | proved (earlier layout) |
| ra_chan | 4 channels | 45,891 | 2,056 | +6.533 | +0.318 | +8.129 | +0.122 | 0 | proved (earlier layout) |
| ra_fcol | 4 carriers | 13,805 | 850 | +5.821 | +0.407 | +7.963 | +0.124 | 0 | proved |
| ra_ctrl | 4 carriers | 20,230 | 1,006 | +2.397 | +0.368 | +2.678 | +0.136 | 0 | proved |
| ra_det | ra_det, own logic | 2,604 | 1,046 | +2.247 | +0.317 | +2.611 | +0.189 | 0 | proved |
| ra_det_mf | sub-module of ra_det | 17,995 | 918 | +7.037 | +0.500 | +8.371 | +0.182 | 0 | proved |
| ra_det_corr | sub-module of ra_det | 10,766 | 791 | +5.689 | +0.374 | +7.863 | +0.179 | 0 | proved |
| ra_det_pick | sub-module of ra_det | 8,433 | 739 | +3.266 | +0.430 | +6.901 | +0.159 | 0 | proved |
| ra_det_fine | sub-module of ra_det | 4,521 | 473 | +3.770 | +0.609 | +7.053 | +0.195 | 0 | proved |
| ra_can | ra_can, own logic | 2,306 | 811 | +1.192 | +0.411 | +2.185 | +0.161 | 0 | proved |
| ra_can_regen | ra_can, own logic of the regenerator | 39,971 | 1,246 | +1.237 | +0.387 | +2.208 | +0.179 | 0 | proved |
| ra_can_sym | sub-module of ra_can | 3,555 | 413 | +0.774 | +0.614 | +2.014 | +0.194 | 0 | proved |
| ra_front | sub-module of ra_can | 23,781 | 1,080 | +7.843 | +0.405 | +8.743 | +0.171 | 0 | proved |
| ra_can_rot | sub-module of ra_can_regen | 7,679 | 635 | +5.935 | +0.378 | +7.972 | +0.185 | 0 | proved |
| ra_can_track | sub-module of ra_can | 9,495 | 636 | +4.845 | +0.430 | +7.532 | +0.187 | 0 | proved |
| ra_can_est | sub-module of ra_can | 19,190 | 935 | +5.723 | +0.383 | +7.877 | +0.152 | 0 | proved |

Slacks are in ns. ra_fbuf's cells include its 64 two-port 1024×32 macros,
16.9 mm² of SRAM. The cells of a parent are those of its netlist without
its black boxes, and ra_det's include the six 64×32 macros of its products
RAM.

#### Detector and canceller

The detector and the canceller have no size parameter, and synthesized
whole they have 45,266 and 105,580 cells (`make pnr-synth-ra_det_whole` and
`make pnr-synth-ra_can_whole`, +2.54 and +2.34 ns at the slow corner). Each
is therefore laid out by the sub-modules of its RTL, each behind a wrapper
of its own:

- the detector's matched filter (ra_det_mf), correlator (ra_det_corr),
  candidate picker (ra_det_pick) and fine step (ra_det_fine);
- the canceller's symbol store (ra_can_sym), the burst front end
  (ra_front, the module that ra_dem also holds), the estimator
  (ra_can_est), the gain track (ra_can_track), the regenerator
  (ra_can_regen) and the regenerator's CORDIC rotator (ra_can_rot). The
  regenerator has 47,779 cells with its rotator
  (`make pnr-synth-ra_can_regen pnr_boxes_ra_can_regen=`) and 39,971
  without, so it is split once more.

The parents hold logic of their own: the visit and copy state machines,
the setting registers, the frame store port and, in the detector, the
products RAM in six 64×32 macros. They are laid out as ra_det and ra_can,
and the regenerator around its rotator as ra_can_regen. Each is synthesized
with its sub-modules as black boxes, whose pins Yosys then turns into ports
of the netlist (syn/evert.tcl). The pieces of the detector have 44,319
cells in all and those of the canceller 105,977, against 45,266 and
105,580 for the whole units, because synthesis no longer optimizes across
their borders.

Every border between a parent and a sub-module thus takes the 6.5 ns port
budget on both sides, as a border between units does. The correlator's
threshold and the regenerator's frequency and zero phase, which the parent
holds for a whole visit or copy, pass through a flop inside the sub-module.
Without it the multipliers behind them missed the clock from the port in
unit synthesis (−0.75 and −1.89 ns). The canceller's parent has 2,932 ports
for 2,306 cells, so it is laid out at a core utilization of 5% instead of
35% (`pnr_flow_ra_can` in syn/pnr.mk), because at 35% its edges hold under
half of its pins. Note that the regenerator is only 29 cells under the
limit.

## Known issues

The failing checks that CI reports as known are listed, with their reasons,
in dv/known_issues.txt. The other open points are these.

- BER target missed. The design gives a BER of 9.67e-3 at 11 dB under the fading
  test conditions (`make target-ber`), against 1e-3, and reaches 1e-3 at
  12.65 dB (`make target-fixed`). The models agree (5.0e-3 floating-point and
  5.3e-3 bit-exact at 11 dB over 600 bursts, 1e-3 at 12.79 and 12.81 dB).
  Three receiver changes were measured: normalization of the soft symbols by
  a slow level average with a limiter that keeps their angle (adopted, from
  about 7e-3 to 5e-3), a Doppler average of 128 symbols (within the spread,
  not adopted), and a decision-aided second pass of the decoder (it loses
  against one pass at every span, 7.7e-3 at 11 dB with the shortest, so it
  is not built). The errors lie in NORMAL bursts, mostly in blocks under
  shadowing dips, and coherent detection with the true channel would give
  about 1e-4, so the loss is in the detector (doc/test_conditions.rst,
  Decoder second pass).
- In the models, 4 or 5 of 600 bursts are missed at every point from 11 to
  14 dB. Those at 11 and 14 dB were traced to dips of the fading over the
  sync word (doc/test_conditions.rst, Missed bursts), and 596 of 600 meets
  the detection target.
- The Doppler review cases check their bursts against the model only, not
  against the transmitted bits.
- With 47 channels at 2,400 sym/s whose bursts all start on one sample, the
  model's mean differential product over one channel's prefix came out
  25 degrees off and its sync word was missed at an Eb/N0 of 25 dB
  (`queue_block_large`, seed 1, first draw, which the generator draws
  again). It does not happen with the other channels silent or sending
  payload over that prefix, so it comes from the other channels' prefixes.
  How it reaches the Doppler estimate was not traced.
- CI misses its half-hour aim. With both blocks it took 45 minutes on 8
  cores in a clean run of this tree. The coverage step merges the counts of
  the runs of `make test` instead of repeating them, and the random-access
  block's mutants run on a build at -O1. Most of the time is the
  random-access block's top-level cases, of which 119 run in `make test`,
  and its 30 mutants.
- rdm_pwr and rdm_out miss the clock in unit synthesis
  (`make pnr-synth-pwr` and `make pnr-synth-out`, −2.09 and −0.30 ns at the
  slow corner), although their layouts meet it (+1.678 and +4.590 ns, see
  Layout). Both paths start at a unit input, which carries the ports' 6.5 ns
  input delay: in rdm_pwr the sample's squares, in rdm_out the channel's
  quota compare that updates its held pages. Their RTL has not been changed,
  and the synthesis check in syn/pnr.mk holds them at −2.10 and −0.31 ns
  until it is, so that neither can get worse unnoticed.
- The equivalence proofs of seven units let an x of the RTL take any value.
  That none of these x reaches a port rests on bound assertions and on
  reading the RTL, not on the checker (see Layout).
- `make pnr` checks the router's DRC only. The kit's KLayout DRC, run by hand
  on rdm_ddet's GDS without its extra rules, gives 42 violations, all of them
  minimum metal density (M2.j to M5.j, TM1.c, TM2.c, M2Fil.h to M5Fil.h),
  because the layouts have no metal fill. LVS was not run, and KLayout DRC
  was not run on the other units.
- The SRAM power grid gives PDN-0110 warnings (242 in rdm_out) where a Metal5 stripe overlaps the end of a macro's Metal4
  bar by only 0.12 µm. The power grid check of rdm_out finds VDD and VSS
  fully connected; the other units' grids were not checked that way.
- Deliberate test bugs: m14 and m23 survive and are waived (each changes the
  reset value of a flag that no output can see). m17 and m35 are proved
  equivalent with `dv/mutants/equiv.sh`. m27 survives its bench and is
  proved equivalent under the framer's read spacing, which the framer's
  cover module asserts in every run; that the framer uses the read data
  only in those cycles is argued from the code, not proved.
- The formal proofs run at four channels. The bound R_APPLY on the time
  from a marker to its retirement is derived in the specification from the
  unit design notes and checked by the soak, not proved.
- Weak spots of the tests: the harness's rule across a reset cannot tell a
  burst lost to the reset from one the design should have delivered before
  it in `reconfig_reset_traffic`, which cuts a packet with one of its resets
  (the other reset cases require every burst closed before a reset to be
  delivered); `reconfig_flush_at_park` at n_p + 1 assumes that the park
  report takes more than one sample spacing to reach control, which the
  specification does not state; the wrap of the 32-bit counters is not
  exercised, because it needs about 7e10 cycles and the specification gives
  no way to preset a counter; INTERNAL_OVERFLOW cannot be provoked legally
  from the ports, so its interrupt is tested in the control testbench only;
  the 0.3 dB fixed-point bound is measured only by `make target-fixed`,
  outside CI; the coverage runs take the `top_*`, `review_*` and reset cases
  and one soak run per build, and leave out the other soak runs and the
  reconfiguration and counter cases to keep CI within its half hour.
- Weak spots of the soak: in its overload cases it reads no counter after
  the stall begins and compares isolation only on bursts outside the stall;
  rate-budget and pool refusals are left to the directed `reconfig_admission`
  case. Its check of R_APPLY runs on at most a few channels, where a marker
  retires within a few samples: small seed 1 still passed with the bound
  set to 5 samples in the generator, and failed only at 0. The worst case
  of the derivation, every channel completing a block together, is not
  driven.
- The flush case of the decoder's worst-case queue (`queue_flush_large`)
  cannot fail on the hazard it was written for at a legal spacing: even with
  the half pointer returning to 0 at a marker, as it did before this tree,
  the restarted channel's first write into the queued half came 29,157
  cycles after the decoder had read it. The framer bench's flush case
  checks the half pointer itself.

## Random-access demodulator

The random-access demodulator (`rdm_ra_top`) is a second top level in this
tree. It receives random-access carriers, where terminals send short bursts
in slots of a frame without coordination, so bursts collide. For each
carrier it stores a frame of samples, decodes what it can, regenerates every
decoded burst and subtracts it from the stored frame, and tries again on what
is left (successive interference cancellation). A burst may be sent twice in
a frame, so a burst decoded in a clean slot also removes its replica from a
slot where it collided. It reuses the demodulator's channelizer, decoder,
output pool and RAM wrappers unchanged.

It is not released yet. Its units run end to end at its top level in both
builds and match the bit-exact model there, its targets are measured on the
design (three are missed), its coverage is above 90% of lines and branches
in both builds, and seven of its eleven units are laid out. The open points
are listed below.

```
 s_axis ─► CHAN ─► FCOL ─► FBUF (2 banks per carrier)
 (I/Q,     carriers frame    ▲   │
  frame mark)       collect  │   ▼
                    SEQ ─► DET ─► DEM ─► DEC ─► ACC ─► OUT ─► m_axis
                     ▲             ▲                 │
                     │             └───── CAN ◄──────┘  re-encode, re-estimate,
                     └── frame state per carrier         regenerate, subtract
 APB ─► CTRL: registers, shadow sets, apply at frame boundaries, admission, counters, irq
```

### Features

- Frames of 2 to 16 slots of 48 to 128 symbols, started by a frame mark on
  s_axis TUSER bit 0 plus a frame offset per carrier. A mark only latches the
  next frame's start, so the offset may exceed the free part of the mark
  period.
- Two frame banks of 8,192 samples of 2 × 12 bits per carrier, each owned by
  the collector or by the SIC engine. Reads outside the frame give zero.
- One SIC engine shared by the carriers in round-robin steps of one slot
  visit, passes over dirty slots up to I_MAX, and a bound on each frame's
  time in SIC that admission checks against the frame period.
- Detector with the matched filter and a differential sync correlation over
  ±G symbols, two candidates a visit, fine timing at 1/64 symbol and the
  carrier offset from a CORDIC, with no divide operator.
- Burst demodulator with de-rotation, matched filter, cubic Farrow
  interpolation at 1/64 symbol and differential detection into the
  decoder's deinterleaver of 2 × 256 words.
- Acceptor with CRC-16, header and duplicate checks against a table of 32
  resolved bursts per carrier compared in parallel, and replay into the
  output pool with two information words ahead of the payload.
- Canceller with TCM re-encoding, timing and offset re-estimation over the
  whole decoded burst, a payload-only gain track over segments of 2^s
  symbols, regeneration at 1/64 symbol and read-modify-write subtraction with
  saturation, and the twin cancelled with the decoded copy's estimates.
- Shadow sets applied at the carrier's next frame boundary, a channelizer
  marker only when the channelizer's own fields change (the first frame
  after it is dropped as RETUNE), flush, admission by geometry, pool quota
  and SIC bound, nine counters per carrier and an interrupt.

The specification is doc/ra_specification.rst, the ports and registers are
in doc/ra_interface.rst and the register header is include/rdm_ra_regs.h.
Unit design notes are doc/design/ra_*.rst, the test plan is
doc/ra_test_plan.rst, the floating-point figures are in
doc/test_conditions.rst (Random-access demodulator), and the design review
rows W1 to W8 are in doc/design_review.rst.

### Builds

| parameter | large | small |
|---|---|---|
| carriers (`NUM_CAR`) | 4 | 1 |
| coefficient banks (`RA_BANKS`) | 4 | 2 |
| output pool (32-bit words) | 2,048 | 512 |

The file lists are rtl/rdm_ra_large.f and rtl/rdm_ra_small.f.

### Testing

The block runs in the same make targets as the demodulator.

- `make lint` and `make elab` check both builds (`ra_top_large`,
  `ra_top_small`).
- `make test` runs the detector and canceller testbenches (dv/tb/ra_det,
  dv/tb/ra_can) in both simulators against the bit-exact model's vectors,
  the frame collector testbench (dv/tb/ra_fcol, and ra_fcol_small at one
  carrier) against a model of the collector's ports, which is the only
  simulation that reaches a DROPPED frame,
  the model self-checks, and the top-level cases of dv/ra_top/ in both
  builds: every packet against the bit-exact model
  (dv/model/rdm_model/ra/fixed/) and every burst against the sent bits, with
  random TREADY and a random start state. The cases cover lone bursts at
  each rate, capture and cancellation of a burst 15 dB below another, a
  replica freed by its twin's cancellation, noise alone, bursts at the frame
  edges, R = 16 and the largest R·C, a long frame offset, all carriers,
  commits (also a retune committed inside a frame), retunes, flushes (also
  timed into the canceller and the decoder, in trains across a step, and
  taking over a pending commit), isolation with and without a stalled sink,
  short frames, header errors, duplicates, sink drops, storage and
  subtraction saturation, frames capped at I_MAX, both candidates of a visit
  decoded, a short worst-load case, resets in traffic, counters, the
  interrupt, every APB refusal, the injection sample, a flush while a
  commit's marker is due, a frame's start and every counter read or cleared
  in the cycle before, of and after its edge, a random soak seed per build, and a smoke
  run of the target measurements with a read-back of the frame banks.
- `make coverage` measures lines and branches of the random-access RTL in
  its own sections (`ra_large`, `ra_small`) from those runs, with cover
  modules bound from dv/coverage (doc/ra_test_plan.rst, Coverage).
- `make formal` proves bank ownership, SIC progress within the bound and
  round-robin service on the collector and sequencer at two carriers
  (formal/README.rst).
- `make mutants-ci` runs the block's 30 deliberate test bugs
  (dv/mutants/mutants.tsv, rows m37 to m68; m54 and m56 left the table
  because their lines are gone).
- `make ra-long` runs the long cases outside CI: the worst admitted load of
  four carriers, the W4 transition, back-to-back frames at the channelizer's
  minimum spacing, a frame's start at the largest OFFSET, and soak seeds 2
  to 41. `make ra-worst-load` runs the
  worst admitted load alone.
- `make ra-targets` measures the plan's targets on the design
  (`make ra-target-lone`, `-residual`, `-two-burst`, `-throughput` and
  `-noise`), each against the floating-point receiver on the same stored
  frames (doc/test_conditions.rst, Figures on the design).
- `make synth-ra` synthesizes and times the large build at 61.44 MHz, and
  `make gate-ra` runs the synthesized small build.

### Measured results

The floating-point figures come from the floating-point receiver on ideal
stored frames (doc/test_conditions.rst gives every command and the
configuration: 16 slots of 128 symbols at 9,600 sym/s, G = 4, a 32-symbol
sync word, R = 8, C = 10).

| target | requirement | floating-point result | measured by |
|---|---|---|---|
| cancellation residual, AWGN, Es/N0 = 30 dB | ≤ −30 dB | −37.1 dB mean, −32.6 dB at the 99th percentile, met | run M1 |
| cancellation residual, fading, Es/N0 = 20 dB, s = 3 | ≤ −15 dB | −11.7 dB mean, missed | run M2 |
| two bursts in one slot, 15 dB apart | both in ≥ 99% of slots | 99.7%, met; 100% within 0.25 symbol and 0.03·Rs | runs M4, M5 |
| two-replica throughput against perfect cancellation, AWGN, loads 0.3, 0.5, 0.7 | ≥ 90% | 99.8%, 100.0%, 99.9%, met | run M6 |
| the same under fading | ≥ 90% | 95.5% met, 87.7% and 82.0% missed | run M7 |
| false candidates on noise alone | ≤ 1e-2 a slot | 2.8e-4, met | run M9 |
| false deliveries on noise alone | ≤ 1e-5 a slot | none in 32,000 slots, which cannot show the target | run M9 |

On the design, through the top-level harness on the large build's four
carriers, with the floating-point receiver on the same stored frames
(doc/test_conditions.rst, Figures on the design). In every case the design's
packets, counters and frame banks equal the bit-exact model's. These runs
were made on the RTL before its timing pipelining, which changes no output,
and before the canceller's rule for a short last gain segment, which gives
the same segments at the R·C = 80 of these runs. They were not repeated on
this tree.

| target | requirement | result on the design | measured by |
|---|---|---|---|
| fixed against floating point, lone bursts, AWGN | within 0.3 dB at PER 1e-2 | +0.51 dB (8.43 against 7.93 dB Eb/N0), missed as measured, 512 bursts a point | `make ra-target-lone` |
| the same under fading | within 0.3 dB | +0.10 dB (13.00 against 12.90 dB), met, 512 bursts a point | `make ra-target-lone` |
| cancellation residual, AWGN, Es/N0 = 30 dB | ≤ −30 dB | −35.9 dB mean, −32.0 dB at the 99th percentile, met, 320 bursts | `make ra-target-residual` |
| cancellation residual, fading, Es/N0 = 20 dB, s = 3 | ≤ −15 dB | −11.6 dB mean, missed, 320 bursts | `make ra-target-residual` |
| two bursts in one slot, 15 dB apart | both in ≥ 99% of slots | 1,023 of 1,024 slots (99.9%), met | `make ra-target-two-burst RA_TARGET_SCALE=0.5` |
| two-replica throughput against perfect cancellation, AWGN, loads 0.3, 0.5, 0.7 | ≥ 90% | 100.0%, 100.0%, 100.0%, met, 32 frames a load | `make ra-target-throughput` |
| the same under fading | ≥ 90% | 100.0% and 93.1% met, 85.5% missed, 32 frames a load | `make ra-target-throughput` |
| false candidates on noise alone | ≤ 1e-2 a slot | none in 1,536 slots, met | `make ra-target-noise RA_TARGET_SCALE=0.25` |
| false deliveries on noise alone | ≤ 1e-5 a slot | none in 76,800 slots of the bit-exact model (the design would take too long), which cannot show the target | `make ra-target-noise RA_TARGET_SCALE=0.25` |
| worst admitted load, four carriers at 9,600 sym/s, largest I_MAX | no frame dropped | none dropped; the longest frame took 538,442 cycles in SIC against a bound of 10,944,512 | `make ra-worst-load` |

In `make test` on this tree, 117 of the block's 119 top-level results pass
bit-exactly against the model and the sent bits, and the close pair fails in
both builds (below). The 28 runs of the detector and canceller benches, the
56 results of the collector benches and the targets' smoke run pass. The
random-access builds bind the checkers of the channelizer, decoder and
output unit as well as their own. On the RTL before the pipelining and the
segment rule, `make ra-long` ran its soak seeds 2 to 41 in both builds (80 of 80
pass), the W4 transition and back-to-back frames at the channelizer's minimum
spacing, which dropped no frame. Its frame start at the largest OFFSET
(`ra_top_frame_edge_max_large`) passes on this tree in 336,014,781 cycles.

`make coverage` gives, for the random-access RTL, 2,740 of 2,788 lines
(98.3%) and 1,129 of 1,190 branches (94.9%) in the large build, and 2,732 of
2,788 lines (98.0%) and 1,117 of 1,190 branches (93.9%) in the small one.
Every one of the block's 47 cover points is hit in at least one build (46 in
the large, 44 in the small). The points missed in one build need a second
carrier, or a carrier number above the small build's one. The collector
benches take every line and branch of the collector, and they alone reach
the cover point of a DROPPED frame.

`make formal` proves all 11 properties of the random-access job unbounded
and reaches its six cover points. `make synth-ra` on this tree gives 333,071
cells and 24.0 mm² (18.7 mm² of SRAM macros, 64 of them two-port 1024×32
macros for the frame banks) and a worst setup slack of +0.34 ns at the slow
corner, from control's applied carrier settings to the output pool's count
of held pages.

Of the block's 30 deliberate test bugs, 26 are killed, m68 among them,
which was drawn when the detector's pipelining rewrote m56's line. m43 and
m48 are waived, m47 is proved equivalent with eqy, and m55 is proved
equivalent from reset with SymbiYosys (dv/known_issues.txt gives each
reason).

`make gate-ra` passes on this tree. The synthesized small build (296,769
cells, macros included, +1.20 ns of setup slack) delivers the burst of
`lone_9600` equal to the model in 894,508 cycles, and started from unknown values it has every control
output known after reset and reads back its ID and BUILD registers. Every unit
is laid out, the detector and the canceller by their sub-modules (see
Layout).

### Known issues of the random-access demodulator

- The cancellation residual under fading misses −15 dB: −11.6 dB on the
  design (`make ra-target-residual`) and −11.7 dB in floating point (run
  M2). The payload part alone is −20.4 dB. The loss is over the sync word,
  where the plan carries the first payload segment's gain back. Linear
  extrapolation of the track was worse (−3.1 dB). Estimating the sync word's
  own gain gives −19.1 dB but loses the close two-burst case on AWGN (81%),
  which the design review's W3 fixed by keeping the sync word out of the
  estimate, so it is not adopted.
- Two-replica throughput under fading misses 90% of perfect cancellation at
  load 0.7 on the design (85.5%, `make ra-target-throughput`), and at loads
  0.5 and 0.7 in floating point (87.7% and 82.0%, run M7). Load 0.5 on the
  design (93.1%) is within the spread of 32 frames. With the twin's gain
  taken from the true channel the floating-point ratio is 99.6% at 0.7, so
  the loss is in the twin's gain track, estimated in a slot where a burst of
  similar power remains. Sync word segments, a longer twin segment and
  I_MAX = 8 did not reach 90%.
- The lone-burst gap on AWGN, +0.51 dB against 0.3 dB, comes from a flat part
  of the PER curve between 8.0 and 8.5 dB, where the design and the
  floating-point receiver differ by one or two bursts in 512. The run cannot
  show the target either way, and a larger one was not made.
- `ra_top_close_pair` fails in both builds. At the case's R·C = 40 the
  bit-exact model delivers both bursts within 0.25 symbol and 0.03·Rs in 377
  of 400 draws and the floating-point receiver in 378 on the same stored
  frames, against 99%, and seed 1 loses the weaker burst. The losses come with
  the stronger burst's refined offset error, set by the weaker burst within
  40 payload symbols. The canceller's last gain segment now takes a short
  remainder (from 363 of 400). Run M5 meets the target at R·C = 80.
- ra_chan is laid out whole with 45,891 cells, above the 40,000 cells of a
  single layout, and rdm_chan at its reduced size of 32 channels with
  44,754. Neither has been laid out by its sub-modules.
- Weak spots of the tests: no top-level case reaches a DROPPED frame,
  because at the channelizer's minimum spacing a 16-slot frame of 128
  symbols lasts 2,621,440 cycles and the longest frame measured 535,526
  cycles in SIC (`make ra-long`). The collector's testbench reaches it at
  the collector's ports, but no simulation gives control a DROPPED event or
  has the sequencer hold a waiting frame, which only the formal cover task
  reaches. Every slot dirty on every pass cannot be reached with decodable
  traffic, and the worst load keeps 6 of 16 slots dirty in passes 2 to 6
  while running all eight passes (`make ra-worst-load`). The edge between
  the two injection rules, OVERRUN_COUNT at its cycle edges and a clear of
  SATURATIONS that meets two increments are reached by no case
  (dv/known_issues.txt).
- Not done yet: the release.
