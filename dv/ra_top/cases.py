import argparse
import math
import os
import sys
import zlib
from dataclasses import dataclass, field

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from rdm_model import tx  # noqa: E402
from rdm_model.fixed import shadow  # noqa: E402
from rdm_model.fixed.vectors import coefficient_banks  # noqa: E402
from rdm_model.ra import air, traffic  # noqa: E402
from rdm_model.ra.fixed import chain, config  # noqa: E402

BUILDS = {"large": dict(carriers=4, banks=4, pool=2048), "small": dict(carriers=1, banks=2, pool=512)}

# REGISTERS
RA_ID = 0x52445241
BUILD = 0x04
IRQ_STATUS = 0x08
SAMPLE_COUNT = 0x10
COMMAND = 0x14
PAGES_USED = 0x18
OVERRUN_COUNT = 0x1C
COMMIT = 1 << 8
COEF_BASE = 0x1000
COEF_STRIDE = 0x400
CAR_BASE = 0x4000
CAR_STRIDE = 0x100
STATE = 0x40
QUOTA = 0x44
LAST_FRAME = 0x48
LAST_COUNTS = 0x4C
COUNTERS = (("FRAMES", 0x50), ("FRAMES_DROPPED", 0x54), ("CANDIDATES", 0x58), ("BURSTS", 0x5C),
            ("ERRORS", 0x60), ("DUPLICATES", 0x64), ("CANCELLATIONS", 0x68), ("SINK_DROPS", 0x6C),
            ("SATURATIONS", 0x70))
BOUND = 0x74
IRQ_FRAME_DONE = 1 << 0
IRQ_FRAME_DROPPED = 1 << 3
IRQ_SATURATION = 1 << 6

# STEP BUDGETS
S_MAX = 21376
TAIL = 64                  # input samples after the last frame
DRAIN_MARGIN = 200000      # cycles


def step_cycles(slot_len, block):
    return 104 * slot_len + 8 * block + 7168


def chan_delay(decimation):
    """Input samples from a sample to the 4-sps output that is centred on it."""
    return 14 + 4 * (32 * decimation - 1)


def frame_bound(cfg, carriers):
    return cfg.i_max * cfg.num_slots * (step_cycles(cfg.slot_len, cfg.block_length)
                                        + (carriers - 1) * S_MAX)


@dataclass
class CarrierPlan:
    carrier: int
    fmt: air.FrameFormat
    freq_hz: float
    level_dbfs: float
    frames: list                    # per mark, a list of traffic bursts or None
    lead: int = 0                   # extra input samples from a mark to the frame on air
    settings: dict = field(default_factory=dict)
    required: list = None           # per mark, indices of the bursts that must be delivered

    @property
    def decimation(self):
        return shadow.FIR_DECIM[shadow.RATE_CODE[self.fmt.symbol_rate]]

    def offset(self):
        return chan_delay(self.decimation) + self.lead


@dataclass
class Case:
    name: str
    carriers: list
    marks: list
    ebn0_db: float = None
    noise_power: float = None
    reference: int = 0
    builds: tuple = ("large", "small")
    notes: str = ""


# FRAME PLACEMENT

def first_marks(plans, gap_frames=1, align=64):
    """Marks for a RETUNE frame, then gap_frames frames of traffic, one mark period apart.

    Every carrier's frame starts on one of its channelizer's output stamps, because the
    carrier's offset is its channelizer delay plus a lead that keeps (mark + O) a multiple of
    8·D. The first mark only starts the frame that the enabling commit drops.
    """
    for plan in plans:
        step = 8 * plan.decimation
        plan.lead += (-(chan_delay(plan.decimation) + plan.lead)) % step
    settle = max(8 * 32 * p.decimation for p in plans)
    first = align * math.ceil(settle / align)
    second = first + align * math.ceil((max(p.offset() for p in plans) + 256) / align)
    period = align * math.ceil(max(p.fmt.frame_samples * p.fmt.input_sps // 4 + 256
                                   for p in plans) / align)
    return [first] + [second + j * period for j in range(gap_frames)]


def case_length(plans, marks):
    return max(marks[-1] + p.offset() + p.fmt.frame_samples * p.fmt.input_sps // 4
               for p in plans) + TAIL


def fmt_of(rate=9600, slots=4, slot_len=64, guard=4, rows=8, cols=5, replicas=2, sync_len=16):
    return air.FrameFormat(symbol_rate=rate, num_slots=slots, slot_length=slot_len, guard=guard,
                           sync=air.STANDARD_SYNC[:sync_len], rows=rows, cols=cols,
                           replicas=replicas)


# CASES

def lone(rng, rate):
    fmt = fmt_of(rate, replicas=1 if rate != 9600 else 2)
    slots = (2,) if fmt.replicas == 1 else (1, 3)
    burst = traffic.make_burst(fmt, rng, slots)
    plan = CarrierPlan(0, fmt, 40000.0, -24.0, [None, [burst]], settings=dict(i_max=2))
    return Case("lone_%d" % rate, [plan], first_marks([plan]), ebn0_db=20.0,
                notes="one burst at %d sym/s" % rate)


def strong_weak(rng):
    fmt = fmt_of(replicas=1)
    weak = traffic.make_burst(fmt, rng, (1,))
    strong = traffic.make_burst(fmt, rng, (1,), power_db=15.0)
    plan = CarrierPlan(0, fmt, -30000.0, -33.0, [None, [strong, weak]], settings=dict(i_max=3))
    return Case("strong_weak", [plan], first_marks([plan]), ebn0_db=14.0,
                notes="two bursts in slot 1, the stronger 15 dB above, Eb/N0 14 dB of the weaker")


def twin_frees(rng):
    fmt = fmt_of()
    a = traffic.make_burst(fmt, rng, (0, 2))
    b = traffic.make_burst(fmt, rng, (2, 3))
    c = traffic.make_burst(fmt, rng, (1, 3))
    plan = CarrierPlan(0, fmt, 10000.0, -24.0, [None, [a, b, c]], settings=dict(i_max=3))
    return Case("twin_frees", [plan], first_marks([plan]), ebn0_db=20.0,
                notes="B collides in both its slots and is freed by the twins of A and C")


def close_pair(rng):
    fmt = fmt_of(replicas=1)
    delta = rng.uniform(-2.0, 2.0)
    offset = rng.uniform(-0.08, 0.08)
    first = traffic.make_burst(fmt, rng, (2,), delta=delta, offset=offset, power_db=15.0)
    second = traffic.make_burst(fmt, rng, (2,), delta=delta + 0.2, offset=offset + 0.025)
    plan = CarrierPlan(0, fmt, 0.0, -33.0, [None, [first, second]], settings=dict(i_max=3, seg=5))
    return Case("close_pair", [plan], first_marks([plan]), ebn0_db=14.0,
                notes="two bursts 0.2 symbol and 0.025 Rs apart, the first 15 dB above the "
                      "second, Eb/N0 14 dB of the weaker")


def noise(rng):
    fmt = fmt_of(slots=8)
    plan = CarrierPlan(0, fmt, -50000.0, -24.0, [None, []], settings=dict(i_max=2, det_thr=208))
    return Case("noise", [plan], first_marks([plan]), ebn0_db=10.0, notes="a frame of noise")


def edges(rng, full):
    if full:
        fmt = fmt_of(slots=16, slot_len=128, guard=8, rows=8, cols=10, sync_len=32)
    else:
        fmt = fmt_of(slots=4, slot_len=64, guard=8, rows=5, cols=6, sync_len=16)
    last = fmt.num_slots - 1
    early = traffic.make_burst(fmt, rng, (0, last - 1), delta=-fmt.guard)
    late = traffic.make_burst(fmt, rng, (1, last), delta=fmt.guard)
    plan = CarrierPlan(0, fmt, 60000.0, -24.0, [None, [early, late]], settings=dict(i_max=3))
    return Case("edges_full" if full else "edges_short", [plan], first_marks([plan]),
                ebn0_db=20.0, notes="a burst at delta -G in the first slot and one at +G in the "
                                    "last slot, each with its twin inside the frame")


def rows_16(rng):
    fmt = fmt_of(slot_len=96, rows=16, cols=4, guard=4)
    bursts = [traffic.make_burst(fmt, rng, (0, 3)), traffic.make_burst(fmt, rng, (1, 2))]
    plan = CarrierPlan(0, fmt, -20000.0, -24.0, [None, bursts], settings=dict(i_max=2))
    return Case("rows_16", [plan], first_marks([plan]), ebn0_db=20.0, notes="R = 16, C = 4")


def largest_block(rng):
    fmt = fmt_of(slots=2, slot_len=128, guard=0, rows=14, cols=8, sync_len=16)
    burst = traffic.make_burst(fmt, rng, (0, 1))
    plan = CarrierPlan(0, fmt, 20000.0, -24.0, [None, [burst]], settings=dict(i_max=2))
    return Case("largest_block", [plan], first_marks([plan]), ebn0_db=20.0,
                notes="R·C = 112, the largest block a slot of 128 holds (R = 14, C = 8)")


def long_offset(rng):
    fmt = fmt_of()
    frames = [None] + [[traffic.make_burst(fmt, rng, tuple(sorted(rng.choice(4, 2, False))))]
                       for _ in range(3)]
    plan = CarrierPlan(0, fmt, -40000.0, -24.0, frames, lead=512, settings=dict(i_max=2))
    marks = first_marks([plan], gap_frames=3)
    return Case("long_offset", [plan], marks, ebn0_db=20.0,
                notes="O exceeds the 256 free samples of the mark period, three frames")


def all_carriers(rng):
    formats = [fmt_of(9600, slots=6, slot_len=64), fmt_of(4800, slots=4, slot_len=48, rows=4,
                                                          cols=6),
               fmt_of(2400, slots=2, slot_len=48, rows=4, cols=6, replicas=1),
               fmt_of(9600, slots=6, slot_len=64, rows=5, cols=8)]
    freqs = (-150000.0, -60000.0, 30000.0, 130000.0)
    plans = []
    for carrier, (fmt, freq) in enumerate(zip(formats, freqs)):
        slots = [(0,), (1,)] if fmt.replicas == 1 else [(0, 3), (1, 2)]
        bursts = [traffic.make_burst(fmt, rng, s) for s in slots[:1 + carrier % 2]]
        plans.append(CarrierPlan(carrier, fmt, freq, -27.0, [None, bursts],
                                 settings=dict(i_max=2)))
    return Case("all_carriers", plans, first_marks(plans), ebn0_db=20.0, builds=("large",),
                notes="four carriers at three rates at once")


CASES = {
    "lone_2400": lambda rng: lone(rng, 2400),
    "lone_4800": lambda rng: lone(rng, 4800),
    "lone_9600": lambda rng: lone(rng, 9600),
    "strong_weak": strong_weak,
    "twin_frees": twin_frees,
    "close_pair": close_pair,
    "noise": noise,
    "edges_full": lambda rng: edges(rng, True),
    "edges_short": lambda rng: edges(rng, False),
    "rows_16": rows_16,
    "largest_block": largest_block,
    "long_offset": long_offset,
    "all_carriers": all_carriers,
}


# MODEL RUN

def carrier_set(plan, bank):
    settings = dict(freq=tx.word_from_frequency(plan.freq_hz) & 0xFFFFFFFF, offset=plan.offset(),
                    bank=bank, shift=2, det_thr=200, seg=7, quota=8)
    settings.update(plan.settings)
    return config.from_format(plan.fmt, **settings)


def bank_numbers(case):
    rates = sorted({p.fmt.symbol_rate for p in case.carriers}, reverse=True)
    return {rate: n for n, rate in enumerate(rates)}


def synthesize(case, rng):
    streams = [traffic.CarrierStream(p.fmt, tx.word_from_frequency(p.freq_hz), p.level_dbfs,
                                     [None if f is None else traffic.FrameDraw(p.fmt, f)
                                      for f in p.frames], p.lead) for p in case.carriers]
    length = case_length(case.carriers, case.marks)
    samples, _ = traffic.synthesize_input(streams, case.marks, length, rng, ebn0_db=case.ebn0_db,
                                          reference=case.reference,
                                          noise_power=case.noise_power)
    return np.stack([samples.real, samples.imag], axis=1).astype(np.int64)


def score(case, results):
    """Errors against the transmitted bits: every required burst delivered, nothing else."""
    errors = []
    for plan in case.carriers:
        result = results[plan.carrier]
        for number, bursts in enumerate(plan.frames):
            if bursts is None:
                continue
            frame = result.results.get(number)
            if frame is None:
                errors.append("carrier %d frame %d was not resolved" % (plan.carrier, number))
                continue
            sent = [b.payload for b in bursts]
            got = [j.bits for j in frame.accepted]
            required = range(len(bursts)) if plan.required is None else plan.required[number]
            for index in required:
                if not any(np.array_equal(sent[index], g) for g in got):
                    errors.append("carrier %d frame %d: burst %d in slots %s not delivered"
                                  % (plan.carrier, number, index, bursts[index].slots))
            for g in got:
                if not any(np.array_equal(s, g) for s in sent):
                    errors.append("carrier %d frame %d: a delivered burst was never sent"
                                  % (plan.carrier, number))
    return errors


# FILES

def spacing(case, cfgs, build):
    cars = BUILDS[build]["carriers"]
    chan_min = len(cfgs) + 16
    sic = max(math.ceil(c.i_max * (step_cycles(c.slot_len, c.block_length) + (cars - 1) * S_MAX)
                        / (c.slot_len * shadow_in_sps(c))) for c in cfgs.values())
    return max(chan_min, sic)


def shadow_in_sps(cfg):
    return 256 >> cfg.rate


def drain_cycles(results, build):
    cars = BUILDS[build]["carriers"]
    longest = 0
    for result in results.values():
        for frame in result.results.values():
            cfg = result.cfg
            visits = len(frame.visits)
            longest = max(longest, visits * (step_cycles(cfg.slot_len, cfg.block_length)
                                              + (cars - 1) * S_MAX))
    return longest + DRAIN_MARGIN


def apb_program(case, cfgs, results, length, build, banks, numbers):
    cars = BUILDS[build]["carriers"]
    pool_pages = BUILDS[build]["pool"] // 16
    lines = [(0, "R", 0x0000, RA_ID),
             (0, "R", BUILD, cars | BUILDS[build]["banks"] << 8 | pool_pages << 16)]
    for rate, bank in sorted(numbers.items(), key=lambda item: item[1]):
        taps = banks[shadow.RATE_CODE[rate]]
        for tap, value in enumerate(taps):
            lines.append((0, "W", COEF_BASE + COEF_STRIDE * bank + 4 * tap, int(value) & 0xFFFFFFFF))
    for carrier, cfg in sorted(cfgs.items()):
        base = CAR_BASE + CAR_STRIDE * carrier
        for index, word in enumerate(cfg.shadow_words()):
            lines.append((0, "W", base + 4 * index, word))
        lines.append((0, "W", COMMAND, carrier | COMMIT, 0))
    lines.append((0, "R", PAGES_USED, sum(c.quota for c in cfgs.values())))

    # closing reads after the drain
    irq = 0
    for carrier, cfg in sorted(cfgs.items()):
        result = results[carrier]
        counts = result.counters()
        base = CAR_BASE + CAR_STRIDE * carrier
        for name, offset in COUNTERS:
            lines.append((length, "R", base + offset, counts[name]))
        last_frame, last_counts = result.last_frame()
        lines.append((length, "R", base + LAST_FRAME, last_frame))
        lines.append((length, "R", base + LAST_COUNTS, last_counts))
        state = 1 << 4 | cfg.rate << 5 | cfg.bank << 8
        lines.append((length, "R", base + STATE, state))
        lines.append((length, "R", base + QUOTA, cfg.quota))
        lines.append((length, "R", base + BOUND, frame_bound(cfg, cars)))
        irq |= IRQ_FRAME_DONE if counts["FRAMES"] else 0
        irq |= IRQ_FRAME_DROPPED if counts["FRAMES_DROPPED"] else 0
        irq |= IRQ_SATURATION if counts["SATURATIONS"] else 0
    lines.append((length, "R", IRQ_STATUS, irq))
    lines.append((length, "R", SAMPLE_COUNT, length))
    lines.append((length, "R", OVERRUN_COUNT, 0))
    return lines


def write_case(directory, case, rng):
    banks = coefficient_banks()
    numbers = bank_numbers(case)
    cfgs = {p.carrier: carrier_set(p, numbers[p.fmt.symbol_rate]) for p in case.carriers}
    samples = synthesize(case, rng)
    taps = {numbers[rate]: banks[shadow.RATE_CODE[rate]] for rate in numbers}
    results = chain.run(samples, case.marks, cfgs, taps)
    errors = score(case, results)
    for error in errors:
        print("ERROR: %s" % error)

    os.makedirs(directory, exist_ok=True)
    marks = np.zeros(len(samples), dtype=np.int64)
    marks[case.marks] = 1
    with open(os.path.join(directory, "samples.txt"), "w") as out:
        out.write("# I Q mark\n")
        np.savetxt(out, np.concatenate([samples, marks[:, None]], axis=1), fmt="%d")
    for carrier, result in results.items():
        with open(os.path.join(directory, "expected_%d.txt" % carrier), "w") as out:
            out.write("# tdata tuser tlast\n")
            for n, packet in enumerate(result.packets):
                if n:
                    out.write("\n")
                out.writelines("%d %d %d\n" % word for word in packet)
    for build in BUILDS:
        if build not in case.builds:
            continue
        with open(os.path.join(directory, "spacing_%s.txt" % build), "w") as out:
            out.write("%d\n" % spacing(case, cfgs, build))
        with open(os.path.join(directory, "apb_%s.txt" % build), "w") as out:
            out.write("# sample W addr data [error], or sample R addr expected; "
                      "a sample at the end runs after the drain\n")
            for line in apb_program(case, cfgs, results, len(samples), build, banks, numbers):
                out.write(" ".join(str(v) for v in line) + "\n")
    with open(os.path.join(directory, "options.txt"), "w") as out:
        out.write("+drain=%d\n" % max(drain_cycles(results, b) for b in case.builds))
    with open(os.path.join(directory, "truth.txt"), "w") as out:
        out.write("# %s\n" % case.notes)
        for plan in case.carriers:
            result = results[plan.carrier]
            for number, bursts in enumerate(plan.frames):
                for burst in bursts or []:
                    out.write("carrier %d frame %d slots %s delta %.3f offset %.4f power %.1f dB\n"
                              % (plan.carrier, number, burst.slots, burst.delta, burst.offset,
                                 burst.power_db))
            for number, frame in sorted(result.results.items()):
                out.write("carrier %d frame %d: status %d, %d passes, %d candidates, %d decodes, "
                          "%d errors, %d duplicates\n" % (
                              plan.carrier, number, frame.status, frame.passes, frame.candidates,
                              frame.decodes, frame.errors, frame.duplicates))
    return errors, results


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write a top-level case of the random-access "
                                                 "demodulator.")
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    rng = np.random.default_rng([args.seed, zlib.crc32(args.case.encode())])
    case = CASES[args.case](rng)
    errors, results = write_case(args.out, case, rng)
    for carrier, result in sorted(results.items()):
        print("carrier %d: %d frames, %d packets" % (carrier, len(result.results),
                                                   len(result.packets)))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
