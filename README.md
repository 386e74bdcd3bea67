# Raichur-DEMOD

Raichur-DEMOD is a multichannel FDMA burst demodulator for trellis-coded
8-DPSK, written in SystemVerilog. It takes one 614.4 kS/s complex baseband
stream, splits it into up to 48 channels (8 in the small build) at 2,400,
4,800 or 9,600 symbols per second, and delivers each channel's decoded bursts
on an AXI4-Stream. It is configured over APB, and a channel can be
reconfigured while the others carry traffic without any change to their
output.

This tree is release 1.0 with the changes planned for release 1.1: a
channelizer FIR of 32·D taps that holds off a neighbour 20 dB stronger at the
legal channel spacing, a sync search that waits for a full sync word after
each close, a deinterleaver half that survives a flush, and RTL formatted and
named to the house rules. The decoder's planned second pass is not built,
because the floating-point model showed that it loses. Every feature of the
specification is in and no data corruption or hang is known. Of the layout
sign-off, only rdm_chan has been laid out and proved again on this tree (see
Layout). The receiver misses its BER target, and that and the other open
points are listed under Known issues.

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

Each step ends with `N passed, N failed`. A failure listed with its reason in
dv/known_issues.txt is reported but does not fail the build.

## Measured results

The figures of the first table come from one run of `bash .ci/run` on this
tree, on 8 cores, with an empty HOME, and from `make gate` on this tree. The
layout, equivalence and synthesis figures are given under Synthesis and
Layout.

| what | result | measured by |
|---|---|---|
| unit testbenches, both simulators, fixed seeds and named cases | 56 of 56 runs pass | `make test` |
| top-level cases against the bit-exact model, both builds (scenarios, reconfiguration, review, queue, counter, reset, soak and short target cases) | 149 of 149 pass | `make test` |
| model self-checks | 175 of 175 pass | `make test` |
| lint and formatting, both builds | 13 of 13 pass | `make lint` |
| elaboration check, both builds | 6 of 6 pass | `make elab` |
| line and branch coverage | 99.2% of lines (2,861 of 2,884) and 98.4% of branches (1,195 of 1,215) in each build, 65 of 65 cover points hit | `make coverage` |
| formal proofs at 4 channels | 22 of 22 properties proved, unbounded | `make formal` |
| deliberate test bugs | 25 of 30 killed, the other 5 waived or proved equivalent (known issues) | `make mutants-ci` |
| synthesized small build on the top-level case `single` | passes (1,200,916 cycles) | `make gate` |
| synthesized small build from unknown values, control outputs known after reset | passes | `make gate` |
| random soak, 46 long cases in both builds (17 with an overload stall, 12 with resets), 611 million cycles, 1,893 bursts | every case passes, on the RTL of release 1.0 | `make top-stress-long` |
| `bash .ci/run` | 446 passed, 0 failed, 5 known issues as listed, in 37 minutes | |

The long soak ran seeds 101 to 123 on the RTL of
release 1.0 and was not repeated on this tree. Its CI seeds run on this tree
in `make test`.

### Receiver targets

The targets are measured on the design through the top-level harness, under
the fading test conditions of doc/test_conditions.rst, at 9,600 sym/s on six
channels 100 kHz apart in the large build (seed 1). They were measured on
this tree before its formatting pass and the naming of the coefficient
window's address fields, and the short target cases of `make test` pass on
this tree. In every run the design's bursts were equal to the bit-exact
model's. The figures equal those of release 1.0: the 9,600 sym/s
coefficient set is unchanged, and the framer's new sync rule changed no
burst of these runs.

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
  build. rdm_chan is laid out at 32 channels. With the FIR of 32·D taps it
  has 51,000 cells at 48 channels and 44,754 at 32, so it stays above
  40,000 cells at its reduced size. At 8 channels its RAMs fall below the
  macro size and become flops, which makes it larger still.

`make pnr-check` (syn/check_pnr.py) reads the reports of every unit and fails
on a missing figure, an unrouted net or a wiring fault, a router DRC
violation, or a negative worst setup or hold slack at either corner. Slacks
are after extraction of the routed layout. Each unit was laid out on three
cores (`PNR_CORES=3`) in 20 to 40 minutes, and none stopped at global
routing. rdm_chan was laid out from the RTL of this tree (synthesis of the
tree as it stands gives a netlist identical to the one laid out). The other
seven units were laid out from the RTL of release 1.0, and their RTL has
changed since: the overflow flags through an interface in every unit, named
fields in rdm_ctrl, rdm_tim, rdm_frm and rdm_out, registered RAM outputs in
rdm_out, the Farrow products in rdm_tim, and the sync rule and half pointer
in rdm_frm. Their rows are the release 1.0 figures and are not yet repeated
on this tree.

| unit | channels | cells | die side (µm) | setup slow | hold slow | setup fast | hold fast | DRC | equivalence |
|---|---|---|---|---|---|---|---|---|---|
| rdm_ddet | 48 | 13,656 | 1,415 | +2.430 | +0.331 | +2.687 | +0.143 | 0 | proved |
| rdm_dec | 48 | 16,413 | 1,417 | +2.487 | +0.375 | +2.712 | +0.109 | 0 | proved |
| rdm_tim | 48 | 26,047 | 1,420 | +1.332 | +0.418 | +2.229 | +0.160 | 0 | proved |
| rdm_pwr | 48 | 25,853 | 1,202 | +1.678 | +0.328 | +2.377 | +0.185 | 0 | proved |
| rdm_frm | 48 | 25,217 | 3,722 | +0.695 | +0.156 | +1.947 | +0.057 | 0 | proved |
| rdm_out | 48 | 31,817 | 2,624 | +3.538 | +0.397 | +7.038 | +0.111 | 0 | proved |
| rdm_chan | 32 | 44,754 | 3,479 | +5.765 | +0.304 | +7.783 | +0.108 | 0 | proved |
| rdm_ctrl | 8 | 34,500 | 1,347 | +1.596 | +0.352 | +2.330 | +0.171 | 0 | proved |

Slacks are in ns, and every unit has every net routed and no wiring fault
(`make pnr-check`, 48 of 48 checks passed, the six of rdm_chan on this
tree). Cells are those of the unit's
synthesized netlist.

`make pnr-eq` proves each routed netlist equal to the unit's RTL, in two
steps: the synthesized netlist against the RTL, then the routed netlist
against the synthesized one register by register. All eight units were
proved, each in under a minute, rdm_chan on this tree (28 s). Every proof starts both designs from two
cycles of reset. Seven units also let an x of the RTL take any value. The
x comes from flop RAMs read at the word being written and from per-channel
arrays read past the last channel; that none of them reaches a port is
argued from the RTL and asserted in simulation, not proved by the checker
(tools/README.rst gives the argument unit by unit). rdm_ddet needs neither
setting.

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
- The layouts of every unit but rdm_chan are from release 1.0 and were not
  repeated on this tree (see Layout).
- CI takes 37 minutes on 8 cores (`bash .ci/run` alone on the machine),
  against an aim of half an hour. It was 28 minutes at release 1.0. The
  steps are CPU-bound throughout, and the time went to the new top-level
  cases (rate change, bank reuse, decoder queue, fade in the sync word, the
  close weak burst on seed 36), the longer filters at 2,400 sym/s, and the
  reset and soak runs added to coverage. The coverage step repeats every
  top-level case of `make test` in an instrumented build (about 5,400 of
  the 15,000 CPU-seconds), which is where a cut would come from.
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
