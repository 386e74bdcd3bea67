import argparse
import json
import math
import os
import re
import shutil
import subprocess
import sys
import time
import zlib
from dataclasses import dataclass, field

for _name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import cases  # noqa: E402
from rdm_model import tx  # noqa: E402
from rdm_model.fixed.vectors import coefficient_banks  # noqa: E402
from rdm_model.ra import air, float_rx, traffic  # noqa: E402
from rdm_model.ra.fixed import chain, fcol, receiver  # noqa: E402

# CONDITIONS
FREQS = (-150000.0, -50000.0, 50000.0, 150000.0)
CARRIERS = len(FREQS)
LEVEL_DBFS = -24.0
DET_THR = 179                 # the floating-point threshold of 0.70, in 1/256
THRESHOLD = DET_THR / 256.0
I_MAX = 4
SEGMENT = {"awgn": 7, "fading": 3}
SMOKE_SLOTS = 4

# PLAN FIGURES
PER_POINT = 1e-2
GAP_DB = 0.3
RESIDUAL_DB = {"awgn": -30.0, "fading": -15.0}
BOTH_DELIVERED = 0.99
THROUGHPUT_RATIO = 0.90
FALSE_CANDIDATES = 1e-2
FALSE_DELIVERIES = 1e-5

# RUN PARAMETERS
# Every carrier takes one of the round robin's turns, so the sample spacing is sized from the
# steps that the bit-exact model takes, with a margin, and never below the channelizer's.
CHAN_SPACING = CARRIERS + 16
WORK_MARGIN = 1.25
DRAIN_MARGIN = 100000         # cycles
RUN_LIMIT = 3600              # seconds a harness run may take
POISSON_95_ZERO = 2.9957      # 95% upper bound on a Poisson mean when none was seen

# Output pool status word and TUSER, as in the harness
SYMBOLS_PER_WORD = 16
INFO_SYMBOLS = 32
COUNTERS = dict(cases.COUNTERS)


# DRAWS
# A job is one case: CARRIERS carriers, each with `frames` frames of one condition after the
# frame that the enabling commit drops.

@dataclass
class Job:
    target: str
    index: int
    condition: dict
    frames: int
    seed: int
    harness: str
    folder: str
    keep: bool = False


def job_rng(job):
    return np.random.default_rng([job.seed, zlib.crc32(job.target.encode()), job.index])


def frame_format(target):
    if target == "smoke":
        return air.FrameFormat(num_slots=SMOKE_SLOTS, replicas=1)
    return air.FrameFormat(replicas=2 if target in ("throughput", "noise") else 1)


def draw_bursts(job, fmt, rng, frame):
    condition = job.condition
    fading = condition.get("channel") == "fading"
    if job.target in ("lone", "smoke"):
        return [traffic.make_burst(fmt, rng, (slot,), fading=fading) for slot in range(fmt.num_slots)]
    if job.target == "residual":
        # Every other slot, so that no two bursts' spans meet.
        first = frame % 2
        return [traffic.make_burst(fmt, rng, (slot,), fading=fading)
                for slot in range(first, fmt.num_slots, 2)]
    if job.target == "two-burst":
        bursts = []
        for slot in range(fmt.num_slots):
            bursts.append(traffic.make_burst(fmt, rng, (slot,), power_db=condition["gap"]))
            bursts.append(traffic.make_burst(fmt, rng, (slot,)))
        return bursts
    if job.target == "throughput":
        return traffic.draw_frame(fmt, rng, condition["load"], fading=fading).bursts
    return []


def make_case(job, fmt, rng):
    segment = SEGMENT[job.condition.get("channel", "awgn")]
    plans = []
    for carrier, freq in enumerate(FREQS):
        frames = [None] + [draw_bursts(job, fmt, rng, f) for f in range(job.frames)]
        plans.append(cases.CarrierPlan(carrier, fmt, freq, job.condition.get("level", LEVEL_DBFS),
                                       frames, settings=dict(i_max=I_MAX, det_thr=DET_THR,
                                                             seg=segment)))
    marks = cases.first_marks(plans, gap_frames=job.frames)
    return cases.Case(job.target, plans, marks, ebn0_db=job.condition["ebn0"], builds=("large",))


def streams_of(case, only=None):
    streams = []
    for plan in case.carriers:
        frames = []
        for number, bursts in enumerate(plan.frames):
            if bursts is None:
                frames.append(None)
                continue
            if only is not None:
                bursts = [b for b in bursts if b is only]
            frames.append(traffic.FrameDraw(plan.fmt, bursts))
        streams.append(traffic.CarrierStream(plan.fmt, tx.word_from_frequency(plan.freq_hz),
                                             plan.level_dbfs, frames, plan.lead))
    return streams


def as_rails(samples):
    return np.stack([samples.real, samples.imag], axis=1).astype(np.int64)


# MODEL AND FLOATING-POINT RECEIVER

def model_setup(case):
    coefficients = coefficient_banks()
    numbers = cases.bank_numbers(case)
    cfgs = {p.carrier: cases.carrier_set(p, numbers[p.fmt.symbol_rate]) for p in case.carriers}
    taps = {numbers[rate]: coefficients[cases.shadow.RATE_CODE[rate]] for rate in numbers}
    return coefficients, numbers, cfgs, taps


def stored_banks(rails, marks, cfg, taps):
    """{frame number: stored bank} of one carrier, through the channelizer and collector."""
    items = chain.channel_items(rails, cfg, taps)
    return {f.number: f.bank for f in fcol.collect(items, marks, cfg) if f.bank is not None}


def complex_bank(bank):
    return bank[:, 0].astype(float) + 1j * bank[:, 1].astype(float)


def burst_span(fmt, burst, replica=0):
    start = burst.start(fmt, replica)
    lo = max(int(np.ceil(air.STORED_SPS * (start - float_rx.MF_SPAN))), 0)
    hi = min(int(np.floor(air.STORED_SPS * (start + burst.a.size - 1 + float_rx.MF_SPAN))) + 1,
             fmt.frame_samples)
    return lo, hi


def replica_waves(fmt, bursts, clean_banks):
    """Noiseless stored replicas of each burst, cut from the burst's own stored frame."""
    waves = []
    for burst, clean in zip(bursts, clean_banks):
        replicas = []
        for replica in range(len(burst.slots)):
            start = burst.start(fmt, replica)
            lo = max(int(np.ceil(air.STORED_SPS * (start - tx.PULSE_SPAN))), 0)
            hi = min(int(np.floor(air.STORED_SPS * (start + burst.a.size - 1 + tx.PULSE_SPAN))) + 1,
                     fmt.frame_samples)
            replicas.append((lo, clean[lo:hi].copy()))
        waves.append(replicas)
    return waves


def float_settings(job, **changes):
    settings = float_rx.Settings(threshold=THRESHOLD, max_passes=I_MAX,
                                 segment=SEGMENT[job.condition.get("channel", "awgn")])
    for name, value in changes.items():
        setattr(settings, name, value)
    return settings


def found_bursts(bursts, payloads):
    return [any(np.array_equal(b.payload, p) for p in payloads) for b in bursts]


def strays(bursts, payloads):
    return sum(1 for p in payloads if not any(np.array_equal(b.payload, p) for b in bursts))


# CASE FILES

def write_case(job, case, rails, results, numbers, coefficients, cfgs):
    os.makedirs(job.folder, exist_ok=True)
    marks = np.zeros(len(rails), dtype=np.int64)
    marks[case.marks] = 1
    with open(os.path.join(job.folder, "samples.txt"), "w") as out:
        np.savetxt(out, np.concatenate([rails, marks[:, None]], axis=1), fmt="%d")
    for carrier, result in results.items():
        with open(os.path.join(job.folder, "expected_%d.txt" % carrier), "w") as out:
            for n, packet in enumerate(result.packets):
                if n:
                    out.write("\n")
                out.writelines("%d %d %d\n" % word for word in packet)
    lines = cases.apb_program(case, cfgs, results, len(rails), "large", coefficients, numbers)
    for carrier in sorted(cfgs):
        base = cases.CAR_BASE + cases.CAR_STRIDE * carrier
        lines += [(len(rails), "L", base + offset) for _, offset in cases.COUNTERS]
    with open(os.path.join(job.folder, "apb_large.txt"), "w") as out:
        out.writelines(" ".join(str(v) for v in line) + "\n" for line in lines)


def sic_work(results, fmt):
    """Worst-case engine cycles of each frame number, summed over the carriers."""
    step = cases.step_cycles(fmt.slot_length, fmt.rows * fmt.cols)
    work = {}
    for result in results.values():
        for number, frame in result.results.items():
            work[number] = work.get(number, 0) + len(frame.visits) * step
    return work


def run_harness(job, spacing, drain, bank_dump):
    args = [job.harness, "+case=" + job.folder, "+spacing=%d" % spacing, "+apb=apb_large.txt",
            "+ready=100", "+seed=1", "+dump=" + os.path.join(job.folder, "packets.txt"),
            "+log=" + os.path.join(job.folder, "apb_log.txt"), "+drain=%d" % drain,
            "+verilator+rand+reset+2", "+verilator+seed+%d" % (job.index + 1)]
    if bank_dump:
        path = os.path.join(job.folder, "banks.txt")
        if os.path.exists(path):
            os.remove(path)
        args.append("+bank_dump=" + path)
    began = time.time()
    try:
        run = subprocess.run(args, capture_output=True, text=True, timeout=RUN_LIMIT)
        output, status = run.stdout + run.stderr, run.returncode
    except subprocess.TimeoutExpired:
        output, status = "ERROR: harness run over %d s\n" % RUN_LIMIT, -1
    with open(os.path.join(job.folder, "harness.log"), "w") as out:
        out.write(output)
    cycles = re.search(r"carriers compared, (\d+) cycles", output)
    return dict(passed=status == 0 and "TEST PASSED" in output,
                ran=cycles is not None, status=status, seconds=time.time() - began,
                cycles=int(cycles.group(1)) if cycles else 0,
                errors=[line for line in output.splitlines() if line.startswith("ERROR")][:5])


def read_packets(path):
    """{(carrier, frame number): [payload bits]} of the packets the design delivered."""
    packets, words, carrier = {}, [], None

    def close():
        if not words:
            return
        symbols = []
        for data, _, _ in words[1:]:
            symbols += [(data >> (2 * n)) & 3 for n in range(SYMBOLS_PER_WORD)]
        symbols = symbols[:(words[0][0] & 0xFFFF) // 2]
        number = words[1][0] & 0xFFFF
        bits = np.array([(s >> b) & 1 for s in symbols[INFO_SYMBOLS:] for b in (0, 1)],
                        dtype=np.uint8)
        packets.setdefault((carrier, number), []).append(bits)
        words.clear()

    if not os.path.exists(path):
        return packets
    with open(path) as lines:
        for line in lines:
            if line.startswith("# carrier"):
                close()
                carrier = int(line.split()[2])
            elif not line.strip():
                close()
            else:
                words.append(tuple(int(v) for v in line.split()))
    close()
    return packets


def read_counters(path):
    """{carrier: {counter: value}} from the logged reads after the drain."""
    names = {offset: name for name, offset in cases.COUNTERS}
    counters = {}
    if not os.path.exists(path):
        return counters
    with open(path) as lines:
        for line in lines:
            fields = line.split()
            if len(fields) < 4 or fields[1] != "L":
                continue
            addr = int(fields[2])
            carrier, offset = divmod(addr - cases.CAR_BASE, cases.CAR_STRIDE)
            if offset in names:
                counters.setdefault(carrier, {})[names[offset]] = int(fields[3])
    return counters


def read_banks(path, depth):
    """{RAM index: stored bank} of the frame store, from the read-back."""
    rows = {}
    current = None
    with open(path) as lines:
        for line in lines:
            if line.startswith("#"):
                found = re.search(r"u_fbuf\.g_bank\[(\d+)\]\..*g_row\[(\d+)\]", line)
                current = None
                if found:
                    current = []
                    rows[(int(found.group(1)), int(found.group(2)))] = current
            elif current is not None:
                current.append(int(line, 16) if "x" not in line.lower() else 0)
    banks = {}
    for (ram, row), words in rows.items():
        bank = banks.setdefault(ram, np.zeros(depth, dtype=np.int64))
        bank[row * len(words):(row + 1) * len(words)] = words
    out = {}
    for ram, words in banks.items():
        rails = np.stack([words & 0xFFF, (words >> 12) & 0xFFF], axis=1)
        out[ram] = np.where(rails >= 0x800, rails - 0x1000, rails)
    return out


# ONE CASE

def run_case(job):
    began = time.time()
    fmt = frame_format(job.target)
    rng = job_rng(job)
    case = make_case(job, fmt, rng)
    coefficients, numbers, cfgs, taps = model_setup(case)
    length = cases.case_length(case.carriers, case.marks)
    clean = []
    samples, _ = traffic.synthesize_input(streams_of(case), case.marks, length, rng,
                                          ebn0_db=case.ebn0_db, clean=clean)
    rails = as_rails(samples)
    results = chain.run(rails, case.marks, cfgs, taps)
    model_seconds = time.time() - began

    work = sic_work(results, fmt)
    frame_input = fmt.frame_samples * fmt.input_sps // air.STORED_SPS
    spacing = max(CHAN_SPACING, math.ceil(WORK_MARGIN * max(work.values()) / frame_input))
    drain = work[max(work)] + DRAIN_MARGIN
    write_case(job, case, rails, results, numbers, coefficients, cfgs)
    residual = job.target in ("residual", "smoke")
    harness = run_harness(job, spacing, drain, residual)
    design = read_packets(os.path.join(job.folder, "packets.txt"))
    counters = read_counters(os.path.join(job.folder, "apb_log.txt"))

    outcome = dict(target=job.target, index=job.index, condition=job.condition,
                   frames=job.frames, spacing=spacing, harness=harness, counters=counters,
                   model_seconds=model_seconds, saturations=sum(
                       r.counters()["SATURATIONS"] for r in results.values()),
                   frames_in_model=sum(len(r.results) for r in results.values()), units=[])

    clean_rails = as_rails(cases.traffic.channel.quantize(clean[0])) if residual else None
    banks = None
    if residual and harness["ran"] and os.path.exists(os.path.join(job.folder, "banks.txt")):
        banks = read_banks(os.path.join(job.folder, "banks.txt"), 8 * 1024)

    for plan in case.carriers:
        cfg = cfgs[plan.carrier]
        result = results[plan.carrier]
        noisy = {f.number: f.bank for f in result.frames if f.bank is not None}
        clean_banks = stored_banks(clean_rails, case.marks, cfg, taps) if residual else None
        for number, bursts in enumerate(plan.frames):
            if bursts is None:
                continue
            got = design.get((plan.carrier, number), [])
            unit = dict(carrier=plan.carrier, frame=number, sent=len(bursts),
                        design=found_bursts(bursts, got), design_stray=strays(bursts, got))
            frame = result.results.get(number)
            unit["model"] = found_bursts(bursts, [j.bits for j in frame.accepted]) if frame else []
            x = complex_bank(noisy[number])
            if job.target in ("lone", "two-burst", "smoke", "noise"):
                fl = float_rx.receive(fmt, x, float_settings(job))
                unit["float"] = found_bursts(bursts, [d.payload for d in fl.delivered])
                unit["float_candidates"] = fl.candidates
                unit["float_stray"] = strays(bursts, [d.payload for d in fl.delivered])
            if job.target == "two-burst":
                unit["slots"] = [(unit["design"][2 * s] and unit["design"][2 * s + 1],
                                  unit["float"][2 * s] and unit["float"][2 * s + 1])
                                 for s in range(fmt.num_slots)]
            if job.target == "throughput":
                unit.update(throughput_float(job, fmt, plan, bursts, number, x, case, cfg, taps))
            if residual:
                unit.update(residuals(job, fmt, bursts, x, clean_banks[number], noisy[number],
                                      frame, banks, plan.carrier))
            outcome["units"].append(unit)

    outcome["seconds"] = time.time() - began
    if harness["passed"] and not job.keep:
        for name in ("samples.txt", "banks.txt"):
            path = os.path.join(job.folder, name)
            if os.path.exists(path):
                os.remove(path)
    return outcome


def throughput_float(job, fmt, plan, bursts, number, x, case, cfg, taps):
    """Float SIC and float SIC with perfect cancellation on the frame the design stored."""
    own = []
    for burst in bursts:
        alone, _ = traffic.synthesize_input(streams_of(case, only=burst), case.marks,
                                            cases.case_length(case.carriers, case.marks), None)
        own.append(complex_bank(stored_banks(as_rails(alone), case.marks, cfg, taps)[number]))
    truth = traffic.StoredFrame(traffic.FrameDraw(fmt, bursts), None, None, [],
                                replica_waves(fmt, bursts, own))
    sic = float_rx.receive(fmt, x, float_settings(job))
    perfect = float_rx.receive(fmt, x, float_settings(job, perfect=True), truth)
    return dict(float=found_bursts(bursts, [d.payload for d in sic.delivered]),
                perfect=found_bursts(bursts, [d.payload for d in perfect.delivered]),
                float_stray=strays(bursts, [d.payload for d in sic.delivered]))


def residuals(job, fmt, bursts, x, clean_bank, noisy_bank, frame, banks, carrier):
    """Residual of each cancelled burst over its span against the burst's power, from the
    design's bank after SIC and from the floating-point receiver on the same stored frame."""
    clean = complex_bank(clean_bank)
    noise = complex_bank(noisy_bank) - clean
    out = dict(bank_match=None, residual_design=[], residual_float=[], residual_model=[])

    fl = float_rx.receive(fmt, x, float_settings(job))
    left = clean.copy()
    for cancellation in fl.cancellations:
        float_rx.subtract(left, cancellation.first, cancellation.wave)
    got = found_bursts(bursts, [d.payload for d in fl.delivered])
    out["float"] = got

    def ratios(after, delivered):
        values = []
        for burst, kept in zip(bursts, delivered):
            lo, hi = burst_span(fmt, burst)
            power = np.sum(np.abs(clean[lo:hi]) ** 2)
            values.append(float(np.sum(np.abs(after[lo:hi]) ** 2) / power) if kept else None)
        return values

    out["residual_float"] = ratios(left, got)
    if frame is None:
        return out
    model_after = complex_bank(frame.bank) - noise
    out["residual_model"] = ratios(model_after, found_bursts(bursts, [j.bits for j in frame.accepted]))
    if banks is None:
        return out

    # The frame's bank is the carrier's RAM whose words equal the model's bank after SIC, or
    # failing that the one closest to it, which is then reported as a mismatch.
    size = fmt.frame_samples
    candidates = [banks[r] for r in (2 * carrier, 2 * carrier + 1) if r in banks]
    if not candidates:
        return out
    differences = [int(np.count_nonzero(np.any(b[:size] != frame.bank[:size], axis=1)))
                   for b in candidates]
    best = int(np.argmin(differences))
    out["bank_match"] = differences[best]
    after = complex_bank(candidates[best][:size]) - noise
    delivered = [j.bits for j in frame.accepted]
    out["residual_design"] = ratios(after, found_bursts(bursts, delivered))
    return out


# FIGURES

def db(value):
    return 10 * math.log10(value) if value > 0 else float("-inf")


def upper_95(count, trials):
    """One-sided 95% upper bound of a rate from count events in trials (Poisson)."""
    if trials == 0:
        return float("nan")
    if count == 0:
        return POISSON_95_ZERO / trials
    return (count + 1.645 * math.sqrt(count) + 1.645 ** 2 / 2 + 1) / trials


def lower_95(successes, trials):
    """One-sided 95% Wilson lower bound of a proportion."""
    if trials == 0:
        return float("nan")
    z = 1.645
    p = successes / trials
    centre = p + z * z / (2 * trials)
    spread = z * math.sqrt(p * (1 - p) / trials + z * z / (4 * trials * trials))
    return (centre - spread) / (1 + z * z / trials)


def crossing(points, level=PER_POINT):
    """Eb/N0 where the PER falls through level, linear in log10(PER) between the two points
    that bracket it, or None when no pair does."""
    points = sorted(points)
    for (x0, p0), (x1, p1) in zip(points, points[1:]):
        if p0 >= level > p1:
            if p1 == 0:
                return None
            return x0 + (x1 - x0) * (math.log10(p0) - math.log10(level)) / (
                math.log10(p0) - math.log10(p1))
    return None


def verdict(met):
    return "met" if met else "missed"


def run_summary(outcomes):
    frames = sum(len(o["units"]) for o in outcomes)
    failed = [o for o in outcomes if not o["harness"]["passed"]]
    lines = ["cases %d, carrier frames %d, harness runs equal to the bit-exact model %d of %d"
             % (len(outcomes), frames, len(outcomes) - len(failed), len(outcomes))]
    for o in failed:
        lines.append("MISMATCH case %d (%s): %s" % (o["index"], json.dumps(o["condition"]),
                                                      "; ".join(o["harness"]["errors"][:3])))
    sat = sum(o["saturations"] for o in outcomes)
    if sat:
        lines.append("stored-sample saturations in the model: %d" % sat)
    cycles = sum(o["harness"]["cycles"] for o in outcomes)
    seconds = sum(o["harness"]["seconds"] for o in outcomes)
    lines.append("simulated %d cycles in %.0f s of harness time (%.0f cycles/s), sample spacing "
                 "%d to %d cycles" % (cycles, seconds, cycles / seconds if seconds else 0,
                                      min(o["spacing"] for o in outcomes),
                                      max(o["spacing"] for o in outcomes)))
    return lines, not failed


def figures_lone(outcomes):
    lines = []
    status = []
    for channel in ("awgn", "fading"):
        rows = {}
        for o in outcomes:
            if o["condition"]["channel"] != channel:
                continue
            row = rows.setdefault(o["condition"]["ebn0"], dict(sent=0, design=0, float=0,
                                                                only_design=0, only_float=0))
            for u in o["units"]:
                row["sent"] += u["sent"]
                row["design"] += u["sent"] - sum(u["design"])
                row["float"] += u["sent"] - sum(u["float"])
                row["only_design"] += sum(1 for d, f in zip(u["design"], u["float"]) if not d and f)
                row["only_float"] += sum(1 for d, f in zip(u["design"], u["float"]) if d and not f)
        if not rows:
            continue
        lines.append("%s: Eb/N0 dB, bursts, design errors, PER, float errors, PER, "
                     "lost by the design alone, by float alone" % channel)
        for ebn0, row in sorted(rows.items()):
            lines.append("  %5.2f  %6d  %5d  %.2e  %5d  %.2e  %4d  %4d" % (
                ebn0, row["sent"], row["design"], row["design"] / row["sent"], row["float"],
                row["float"] / row["sent"], row["only_design"], row["only_float"]))
        design = crossing([(e, r["design"] / r["sent"]) for e, r in rows.items()])
        reference = crossing([(e, r["float"] / r["sent"]) for e, r in rows.items()])
        if design is None or reference is None:
            lines.append("%s: PER %.0e not bracketed by the points, no gap" % (channel, PER_POINT))
            status.append("%s not measured" % channel)
            continue
        gap = design - reference
        lines.append("%s: PER %.0e at Eb/N0 %.2f dB (design), %.2f dB (float), gap %+.2f dB, "
                     "target within %.1f dB: %s" % (channel, PER_POINT, design, reference, gap,
                                                     GAP_DB, verdict(abs(gap) <= GAP_DB)))
        status.append("%s %s" % (channel, verdict(abs(gap) <= GAP_DB)))
    return lines, status


def summarize_residual(values):
    kept = np.array([v for v in values if v is not None])
    if kept.size == 0:
        return None
    return dict(count=int(kept.size), mean=db(float(np.mean(kept))),
                p99=db(float(np.percentile(kept, 99))), worst=db(float(np.max(kept))))


def figures_residual(outcomes):
    lines = []
    status = []
    for channel in ("awgn", "fading"):
        chosen = [o for o in outcomes if o["condition"]["channel"] == channel]
        if not chosen:
            continue
        units = [u for o in chosen for u in o["units"]]
        sent = sum(u["sent"] for u in units)
        matched = sum(1 for u in units if u.get("bank_match") == 0)
        read = sum(1 for u in units if u.get("bank_match") is not None)
        esn0 = chosen[0]["condition"]["ebn0"] + 10 * math.log10(2)
        lines.append("%s, Es/N0 %.1f dB, s = %d: %d bursts in %d frames; design bank read back "
                     "for %d frames, equal to the bit-exact model's bank after SIC in %d"
                     % (channel, esn0, SEGMENT[channel], sent, len(units), read, matched))
        target = RESIDUAL_DB[channel]
        for name, key in (("design", "residual_design"), ("bit-exact model", "residual_model"),
                          ("float", "residual_float")):
            figure = summarize_residual([v for u in units for v in u.get(key, [])])
            if figure is None:
                lines.append("  %s: no burst cancelled or no bank read" % name)
                if name == "design":
                    status.append("%s not measured" % channel)
                continue
            lines.append("  %s: %d bursts cancelled, mean %.1f dB, 99th percentile %.1f dB, "
                         "worst %.1f dB, target mean <= %.0f dB: %s" % (
                             name, figure["count"], figure["mean"], figure["p99"],
                             figure["worst"], target, verdict(figure["mean"] <= target)))
            if name == "design":
                status.append("%s %s" % (channel, verdict(figure["mean"] <= target)))
    return lines, status


def figures_two_burst(outcomes):
    slots = [s for o in outcomes for u in o["units"] for s in u["slots"]]
    both = sum(1 for d, _ in slots if d)
    both_float = sum(1 for _, f in slots if f)
    stray = sum(u["design_stray"] for o in outcomes for u in o["units"])
    share = both / len(slots)
    lines = ["slots %d, both delivered by the design in %d (%.2f%%, one-sided 95%% lower bound "
             "%.2f%%), by float on the same stored frames in %d (%.2f%%), design deliveries "
             "never sent %d" % (len(slots), both, 100 * share, 100 * lower_95(both, len(slots)),
                                both_float, 100 * both_float / len(slots), stray),
             "target >= %.0f%% of slots: %s" % (100 * BOTH_DELIVERED,
                                                 verdict(share >= BOTH_DELIVERED))]
    return lines, [verdict(share >= BOTH_DELIVERED)]


def figures_throughput(outcomes):
    lines = ["channel, load, frames, bursts sent, throughput of the design, float SIC, float "
             "with perfect cancellation (bursts a slot), design over perfect"]
    status = []
    groups = {}
    for o in outcomes:
        key = (o["condition"]["channel"], o["condition"]["load"])
        groups.setdefault(key, []).extend(o["units"])
    for (channel, load), units in sorted(groups.items()):
        slots = len(units) * frame_format("throughput").num_slots
        sent = sum(u["sent"] for u in units)
        design = sum(sum(u["design"]) for u in units)
        real = sum(sum(u["float"]) for u in units)
        ideal = sum(sum(u["perfect"]) for u in units)
        ratio = design / ideal if ideal else float("nan")
        stray = sum(u["design_stray"] for u in units)
        lines.append("  %-6s %.1f  %4d  %5d  %.4f  %.4f  %.4f  %.1f%%  %s (design strays %d)" % (
            channel, load, len(units), sent, design / slots, real / slots, ideal / slots,
            100 * ratio, verdict(ratio >= THROUGHPUT_RATIO), stray))
        status.append("%s %.1f %s" % (channel, load, verdict(ratio >= THROUGHPUT_RATIO)))
    return lines, status


def figures_noise(outcomes, model):
    units = [u for o in outcomes for u in o["units"]]
    slots = len(units) * frame_format("noise").num_slots
    candidates = sum(c.get("CANDIDATES", 0) for o in outcomes for c in o["counters"].values())
    deliveries = sum(c.get("BURSTS", 0) for o in outcomes for c in o["counters"].values())
    read = sum(1 for o in outcomes for c in o["counters"].values() if "CANDIDATES" in c)
    float_candidates = sum(u["float_candidates"] for u in units)
    rate = candidates / slots
    lines = ["design: %d slots in %d frames, CANDIDATES counters read on %d carriers, %d false "
             "candidates (%.2e a slot, 95%% upper bound %.2e), %d deliveries" % (
                 slots, len(units), read, candidates, rate, upper_95(candidates, slots),
                 deliveries),
             "float on the same stored frames: %d candidates (%.2e a slot)"
             % (float_candidates, float_candidates / slots),
             "false candidates, target <= %.0e a slot: %s" % (
                 FALSE_CANDIDATES, verdict(upper_95(candidates, slots) <= FALSE_CANDIDATES))]
    status = ["candidates %s" % verdict(upper_95(candidates, slots) <= FALSE_CANDIDATES)]
    if model:
        slots_model = model["slots"]
        bound = upper_95(model["deliveries"], slots_model)
        lines.append("bit-exact model alone: %d slots in %d frames, %d candidates (%.2e a slot), "
                     "%d CRC or header failures, %d false deliveries, 95%% upper bound %.2e a slot"
                     % (slots_model, model["frames"], model["candidates"],
                        model["candidates"] / slots_model, model["errors"], model["deliveries"],
                        bound))
        shown = bound <= FALSE_DELIVERIES
        lines.append("false deliveries, target <= %.0e a slot: %s" % (
            FALSE_DELIVERIES, "met" if shown else
            ("missed" if model["deliveries"] / slots_model > FALSE_DELIVERIES else "not shown")))
        status.append("deliveries %s" % ("met" if shown else "not shown"))
    return lines, status


# NOISE ON THE BIT-EXACT MODEL

def model_noise(task):
    """Frames of noise on every carrier through the bit-exact model alone."""
    seed, index, frames = task
    fmt = frame_format("noise")
    job = Job("noise-model", index, dict(channel="awgn", ebn0=NOISE_EBN0), frames, seed, "", "")
    rng = job_rng(job)
    case = make_case(job, fmt, rng)
    _, _, cfgs, taps = model_setup(case)
    samples, _ = traffic.synthesize_input(streams_of(case), case.marks,
                                          cases.case_length(case.carriers, case.marks), rng,
                                          ebn0_db=case.ebn0_db)
    results = chain.run(as_rails(samples), case.marks, cfgs, taps)
    counts = dict(frames=0, candidates=0, errors=0, deliveries=0)
    for result in results.values():
        for frame in result.results.values():
            counts["frames"] += 1
            counts["candidates"] += frame.candidates
            counts["errors"] += frame.errors
            counts["deliveries"] += len(frame.accepted)
    return counts


# PLANS
# Each target's cases, sized so that a target takes about 40 minutes at two jobs. Alone the
# measurement build runs about 190,000 cycles a second, and with two runs on a shared machine
# 70,000 to 110,000, which is what the sizes take.

NOISE_EBN0 = 14.0
LONE_POINTS = {"awgn": (7.0, 7.5, 8.0, 8.5), "fading": (12.0, 14.0, 16.0, 18.0)}


def plan_jobs(target, args):
    scale = args.scale
    jobs = []

    def add(condition, frames, count):
        for _ in range(max(1, int(round(count * scale)))):
            jobs.append((condition, frames))

    if target == "lone":
        for channel, points in LONE_POINTS.items():
            for ebn0 in points:
                add(dict(channel=channel, ebn0=ebn0), 4, 2)
    elif target == "residual":
        add(dict(channel="awgn", ebn0=30.0 - 10 * math.log10(2)), 2, 5)
        add(dict(channel="fading", ebn0=20.0 - 10 * math.log10(2)), 2, 5)
    elif target == "two-burst":
        add(dict(channel="awgn", ebn0=14.0, gap=15.0, level=-33.0), 4, 8)
    elif target == "throughput":
        for channel in ("awgn", "fading"):
            for load in (0.3, 0.5, 0.7):
                add(dict(channel=channel, ebn0=14.0, load=load), 4, 2)
    elif target == "noise":
        add(dict(channel="awgn", ebn0=NOISE_EBN0), 6, 16)
    elif target == "smoke":
        jobs.append((dict(channel="awgn", ebn0=12.0), 1))
    return jobs


def main(argv=None):
    parser = argparse.ArgumentParser(description="Measure the random-access demodulator's "
                                                 "targets on the design.")
    parser.add_argument("target", choices=("lone", "residual", "two-burst", "throughput",
                                           "noise", "smoke"))
    parser.add_argument("--harness", required=True)
    parser.add_argument("--out", required=True, help="folder of the cases and raw outcomes")
    parser.add_argument("--result", required=True, help="file of the figures")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--scale", type=float, default=1.0, help="cases per condition, scaled")
    parser.add_argument("--model-frames", type=int, default=19200,
                        help="noise: frames on the bit-exact model alone, scaled")
    parser.add_argument("--keep", action="store_true", help="keep the samples of passing cases")
    args = parser.parse_args(argv)

    began = time.time()
    if not os.access(args.harness, os.X_OK):
        print("ERROR: no harness at %s" % args.harness)
        return 1
    if os.path.isdir(args.out):
        shutil.rmtree(args.out)
    os.makedirs(args.out)
    jobs = [Job(args.target, n, condition, frames, args.seed, os.path.abspath(args.harness),
                os.path.join(args.out, "case_%03d" % n), args.keep)
            for n, (condition, frames) in enumerate(plan_jobs(args.target, args))]

    from multiprocessing import Pool
    with Pool(max(1, args.jobs)) as pool:
        outcomes = []
        for outcome in pool.imap_unordered(run_case, jobs):
            outcomes.append(outcome)
            print("case %d: %s, %d frames, %s, %.0f s" % (
                outcome["index"], json.dumps(outcome["condition"]), len(outcome["units"]),
                "equal to the model" if outcome["harness"]["passed"] else "MISMATCH",
                outcome["seconds"]), flush=True)
        model = None
        if args.target == "noise" and args.model_frames > 0:
            per_task = 50
            tasks = [(args.seed, 1000 + n, per_task)
                     for n in range(math.ceil(args.model_frames * args.scale / (per_task * CARRIERS)))]
            model = dict(frames=0, candidates=0, errors=0, deliveries=0)
            for counts in pool.imap_unordered(model_noise, tasks):
                for key in model:
                    model[key] += counts[key]
            model["slots"] = model["frames"] * frame_format("noise").num_slots
    outcomes.sort(key=lambda o: o["index"])
    with open(os.path.join(args.out, "outcomes.json"), "w") as out:
        json.dump(outcomes, out, default=lambda v: bool(v) if isinstance(v, np.bool_) else int(v))

    unrun = [o for o in outcomes if not o["harness"]["ran"]]
    lines, equal = run_summary(outcomes)
    figure = {"lone": figures_lone, "residual": figures_residual,
              "two-burst": figures_two_burst, "throughput": figures_throughput,
              "smoke": figures_lone}[args.target] if args.target != "noise" else None
    if args.target == "noise":
        more, status = figures_noise(outcomes, model)
    else:
        more, status = figure(outcomes)
    lines += more
    lines.append("ra-target-%s: %s, %.0f s at %d jobs" % (args.target, ", ".join(status),
                                                          time.time() - began, args.jobs))
    os.makedirs(os.path.dirname(os.path.abspath(args.result)), exist_ok=True)
    with open(args.result, "w") as out:
        out.write("\n".join(lines) + "\n")
    print("\n".join(lines))

    if unrun:
        print("ERROR: %d harness runs did not finish" % len(unrun))
        return 1
    if args.target == "smoke":
        return smoke_verdict(outcomes, equal)
    return 0


def smoke_verdict(outcomes, equal):
    """The CI smoke: the design equals the model, delivers every burst at a high Eb/N0, and its
    banks read back equal to the model's after SIC."""
    errors = []
    if not equal:
        errors.append("the design differs from the bit-exact model")
    for o in outcomes:
        for u in o["units"]:
            if not all(u["design"]) or u["design_stray"]:
                errors.append("carrier %d frame %d: %d of %d bursts delivered, %d strays" % (
                    u["carrier"], u["frame"], sum(u["design"]), u["sent"], u["design_stray"]))
            if u.get("bank_match") != 0:
                errors.append("carrier %d frame %d: bank after SIC differs from the model in %s "
                              "samples" % (u["carrier"], u["frame"], u.get("bank_match")))
            design = [v for v in u["residual_design"] if v is not None]
            if len(design) != u["sent"]:
                errors.append("carrier %d frame %d: residual of %d bursts of %d" % (
                    u["carrier"], u["frame"], len(design), u["sent"]))
    for error in errors:
        print("ERROR: %s" % error)
    print("TEST PASSED" if not errors else "TEST FAILED with %d errors" % len(errors))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
