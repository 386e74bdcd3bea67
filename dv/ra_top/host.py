import argparse
import math
import os
import re
import sys
import zlib
from dataclasses import dataclass, field

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, HERE)

from rdm_model import tx  # noqa: E402
from rdm_model.fixed import shadow  # noqa: E402
from rdm_model.fixed.vectors import coefficient_banks  # noqa: E402
from rdm_model.ra import air, traffic  # noqa: E402
from rdm_model.ra.fixed import acc, admit, config, out, receiver, seq, timeline  # noqa: E402
from rdm_model.ra.fixed.config import replace  # noqa: E402
from cases import chan_delay, fmt_of  # noqa: E402


def read_header(path):
    """Numeric #defines of the register header."""
    values = {}
    with open(path) as lines:
        for line in lines:
            found = re.match(r"#define\s+(RA_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$", line.strip())
            if found:
                values[found.group(1)] = int(found.group(2), 0)
    return values


REG = read_header(os.path.join(HERE, "..", "..", "include", "rdm_ra_regs.h"))
RA_ID = REG["RA_ID_VALUE"]
BUILD = REG["RA_BUILD"]
IRQ_STATUS = REG["RA_IRQ_STATUS"]
IRQ_ENABLE = REG["RA_IRQ_ENABLE"]
SAMPLE_COUNT = REG["RA_SAMPLE_COUNT"]
COMMAND = REG["RA_COMMAND"]
PAGES_USED = REG["RA_PAGES_USED"]
OVERRUN_COUNT = REG["RA_OVERRUN_COUNT"]
COMMIT = REG["RA_COMMAND_COMMIT"]
FLUSH = REG["RA_COMMAND_FLUSH"]
COEF_BASE = REG["RA_COEF_BASE"]
COEF_STRIDE = REG["RA_COEF_BANK_STRIDE"]
CAR_BASE = REG["RA_CAR_BASE"]
CAR_STRIDE = REG["RA_CAR_STRIDE"]
STATE = REG["RA_CAR_STATE"]
QUOTA = REG["RA_CAR_QUOTA"]
LAST_FRAME = REG["RA_CAR_LAST_FRAME"]
LAST_COUNTS = REG["RA_CAR_LAST_COUNTS"]
BOUND = REG["RA_CAR_BOUND"]
SH_FREQ = REG["RA_SH_FREQ"]
COUNTERS = tuple((name, REG["RA_CAR_" + name]) for name in timeline.COUNTER_NAMES)
COUNTER = dict(COUNTERS)
ALIGN = 64              # input samples; marks and host events on this grid keep frames on the
                        # channelizer's output grid
SETTLE = 2048           # input samples after a host event before anything is read from it
DRAIN_MARGIN = 100000   # cycles
SEED = 1                # of the run, for cases whose runs share one draw


class ScenarioError(Exception):
    """The model run does not show what the case is built to show."""


def carrier_reg(carrier, offset):
    return CAR_BASE + CAR_STRIDE * carrier + offset


def tap_addr(bank, tap):
    return COEF_BASE + COEF_STRIDE * bank + 4 * tap


def offset_of(decimation, lead=0):
    """A frame offset that puts (mark + O) on the output grid of a channelizer restarted on
    the ALIGN grid, at least the channelizer's delay plus lead."""
    step = 8 * decimation
    base = chan_delay(decimation) + lead
    return base + (-base) % step


def decimation(rate):
    return shadow.FIR_DECIM[rate]


def input_frame(cfg):
    """Input samples of a frame."""
    return cfg.frame_symbols * (256 >> cfg.rate)


# APB PROGRAM

class Program:
    """The APB program of one build, with the host's view of control."""

    def __init__(self, build):
        self.build = build
        self.control = admit.Control(build)
        self.lines = []
        self.events = {c: [] for c in range(self.control.carriers)}
        self.refused = 0

    @property
    def carriers(self):
        return self.control.carriers

    def line(self, sample, kind, *fields):
        self.lines.append((sample, kind) + tuple(fields))

    def write(self, sample, addr, data, error=0, strobe=None):
        fields = [addr, data & 0xFFFFFFFF, error] + ([strobe] if strobe is not None else [])
        self.line(sample, "W", *fields)

    def read(self, sample, addr, expected, error=0):
        if isinstance(expected, (list, tuple)):
            text = ",".join(str(v & 0xFFFFFFFF) for v in expected)
        else:
            text = str(expected & 0xFFFFFFFF)
        self.line(sample, "R", addr, text, error)

    def look(self, sample, addr, error=-1):
        self.line(sample, "L", addr, 0, error)

    def shadow(self, sample, carrier, cfg):
        refused = int(self.control.write_refused(carrier)) if carrier < self.carriers else 1
        for index, word in enumerate(cfg.shadow_words()):
            self.write(sample, carrier_reg(carrier, 4 * index), word, refused)
        if not refused:
            self.control.car[carrier].shadow = cfg

    def command(self, sample, carrier, commit=True, flush=False, sic_window=0, settle=True,
                event_sample=None):
        """A COMMAND; an accepted one is applied at once in the host's view, which the cases
        keep true by issuing it between frames (or by flushing) and leaving the carrier
        alone until it has drained."""
        word = carrier | (COMMIT if commit else 0) | (FLUSH if flush else 0)
        reason = self.control.command(carrier, commit, flush)
        self.write(sample, COMMAND, word, int(reason is not None))
        if reason is not None:
            self.refused += 1
            return reason
        cfg = self.control.car[carrier].shadow
        self.control.apply(carrier)
        if settle:
            self.control.drained(carrier)
        when = sample if event_sample is None else event_sample
        self.events[carrier].append(timeline.HostEvent(when, cfg, flush, sic_window))
        return None

    def set_carrier(self, sample, carrier, cfg, flush=False, sic_window=0):
        self.shadow(sample, carrier, cfg)
        return self.command(sample, carrier, commit=not flush, flush=flush, sic_window=sic_window)

    def coefficients(self, sample, bank, taps, error=0):
        for tap, value in enumerate(taps):
            self.write(sample, tap_addr(bank, tap), int(value), error)

    def text(self):
        rows = ["# sample kind fields (see the harness)"]
        rows += [" ".join(str(v) for v in line) for line in self.lines]
        return "\n".join(rows) + "\n"


# TRAFFIC

@dataclass
class Air:
    """What one carrier sends after mark j: the frame format, its tuning and its bursts."""
    cfg: config.CarrierSet
    lead: int
    bursts: list
    level_dbfs: float = -24.0


def synthesize(air_frames, marks, length, rng, noise_power):
    """air_frames: {carrier: [Air or None per mark]}."""
    streams = []
    for carrier, frames in air_frames.items():
        for index, item in enumerate(frames):
            if item is None or not item.bursts:
                continue
            fmt = config.to_format(item.cfg)
            per_mark = [None] * len(marks)
            per_mark[index] = traffic.FrameDraw(fmt, item.bursts)
            word = item.cfg.freq - (1 << 32) if item.cfg.freq >> 31 else item.cfg.freq
            streams.append(traffic.CarrierStream(fmt, word, item.level_dbfs, per_mark, item.lead))
    if not streams:
        streams = [traffic.CarrierStream(fmt_of(), 0, -40.0, [None] * len(marks))]
    samples, _ = traffic.synthesize_input(streams, marks, length, rng, noise_power=noise_power)
    return np.stack([samples.real, samples.imag], axis=1).astype(np.int64)


def noise_for(rate, level_dbfs=-24.0, ebn0_db=20.0):
    from rdm_model import channel
    return channel.noise_variance(level_dbfs, shadow.RATES[rate], ebn0_db)


def carrier_cfg(fmt, freq_hz, bank, lead=0, **settings):
    rate = shadow.RATE_CODE[fmt.symbol_rate]
    values = dict(freq=tx.word_from_frequency(freq_hz) & 0xFFFFFFFF,
                  offset=offset_of(decimation(rate), lead), bank=bank, shift=2, det_thr=200,
                  seg=7, quota=8, i_max=2)
    values.update(settings)
    return config.from_format(fmt, **values)


def air_lead(cfg):
    """Input samples from a mark to the frame on air for a carrier's offset."""
    return cfg.offset - chan_delay(decimation(cfg.rate))


# CASE FOLDER

@dataclass
class Case:
    name: str
    samples: np.ndarray
    marks: list
    programs: dict                      # build: Program
    lines: dict = field(default_factory=dict)          # carrier: timeline.Timeline
    spacing: dict = field(default_factory=dict)        # build: cycles a sample
    options: list = field(default_factory=list)
    stalls: list = field(default_factory=list)
    resets: list = field(default_factory=list)
    epochs: dict = field(default_factory=dict)         # (carrier, epoch): packets
    truth: list = field(default_factory=list)
    drain: int = DRAIN_MARGIN
    groups: str = "exact"               # exact, tied (one uncertain frame) or any
    silent: tuple = ()                  # carriers that must deliver nothing
    extra_files: dict = field(default_factory=dict)


def chan_spacing(rates, build):
    """rates: the fastest rate code of each enabled carrier. The block has no rate budget, so the
    channelizer needs only its sweep."""
    return len(rates) + 16


def min_spacing(sets, build):
    """sets: {carrier: every set it uses}."""
    carriers = admit.BUILDS[build]["carriers"]
    enabled = {c: [s for s in group if s.enable] for c, group in sets.items() if c < carriers}
    rates = [max(s.rate for s in group) for group in enabled.values() if group]
    sic = max([admit.sic_spacing(s, carriers) for group in enabled.values() for s in group],
              default=0)
    return max(chan_spacing(rates, build), sic)


def expected_text(line, choice=None, tied=False, uncertain_groups=None):
    """An expected file: packets in groups by frame, with the counts a cut frame may deliver."""
    rows = ["# tdata tuser tlast"]
    groups = line.packet_groups(choice)
    counts = {}
    for item in line.uncertain:
        counts[item.number] = [len(out.packets(line.carrier, o.items)) for o in item.options]
    if uncertain_groups:
        counts.update(uncertain_groups)
    if not counts:
        packets = [p for _, group in groups for p in group]
        for n, packet in enumerate(packets):
            if n:
                rows.append("")
            rows.extend("%d %d %d" % word for word in packet)
        return "\n".join(rows) + "\n"
    for number, packets in groups:
        if number in counts:
            if not packets:
                continue
            mode = "tied" if tied else "any"
            rows.append("# group %d %s %s" % (number, mode, ",".join(str(c) for c in counts[number])))
        else:
            rows.append("# group %d any %d" % (number, len(packets)))
        for packet in packets:
            rows.extend("%d %d %d" % word for word in packet)
            rows.append("")
    return "\n".join(rows) + "\n"


def write_case(directory, case):
    os.makedirs(directory, exist_ok=True)
    marks = np.zeros(len(case.samples), dtype=np.int64)
    marks[[m for m in case.marks if m < len(case.samples)]] = 1
    with open(os.path.join(directory, "samples.txt"), "w") as out_file:
        out_file.write("# I Q mark\n")
        np.savetxt(out_file, np.concatenate([case.samples, marks[:, None]], axis=1), fmt="%d")
    for carrier, line in case.lines.items():
        tied = case.groups == "tied" and line.uncertain
        choice = None
        # the widest option fixes the packets listed, the counts cut them per alternative
        if line.uncertain:
            choice = [len(item.options) - 1 for item in line.uncertain]
        with open(os.path.join(directory, "expected_%d.txt" % carrier), "w") as out_file:
            out_file.write(expected_text(line, choice, bool(tied)))
    for carrier in case.silent:
        with open(os.path.join(directory, "expected_%d.txt" % carrier), "w") as out_file:
            out_file.write("# tdata tuser tlast\n")
    for (carrier, epoch), packets in case.epochs.items():
        with open(os.path.join(directory, "expected_%d_e%d.txt" % (carrier, epoch)), "w") as out_file:
            out_file.write("# tdata tuser tlast\n")
            for n, packet in enumerate(packets):
                if n:
                    out_file.write("\n")
                out_file.writelines("%d %d %d\n" % word for word in packet)
    for build, program in case.programs.items():
        with open(os.path.join(directory, "apb_%s.txt" % build), "w") as out_file:
            out_file.write(program.text())
        with open(os.path.join(directory, "spacing_%s.txt" % build), "w") as out_file:
            out_file.write("%d\n" % case.spacing[build])
    with open(os.path.join(directory, "stall.txt"), "w") as out_file:
        out_file.write("# from_sample cycles [until_sample]\n")
        out_file.writelines(" ".join(str(v) for v in s) + "\n" for s in case.stalls)
    with open(os.path.join(directory, "resets.txt"), "w") as out_file:
        out_file.write("# before_sample cycles\n")
        out_file.writelines("%d %d\n" % r for r in case.resets)
    with open(os.path.join(directory, "options.txt"), "w") as out_file:
        out_file.write(" ".join(["+drain=%d" % case.drain] + case.options) + "\n")
    with open(os.path.join(directory, "truth.txt"), "w") as out_file:
        out_file.write("\n".join(case.truth) + "\n")
    for name, text in case.extra_files.items():
        with open(os.path.join(directory, name), "w") as out_file:
            out_file.write(text)


# CLOSING READS

def closing_reads(program, case, at, choice_sets=None, sink_drops=None, irq_extra=0,
                  since=None):
    """Counters, last frame, state and interrupt of every carrier after the drain.

    choice_sets lists the alternatives of the case's one uncertain frame, in order.
    """
    irq = [irq_extra] * max(1, len(choice_sets or [None]))
    for carrier in range(program.carriers):
        c = program.control.car[carrier]
        base = CAR_BASE + CAR_STRIDE * carrier
        line = case.lines.get(carrier)
        alternatives = choice_sets or [None]
        values = {}
        for a, choice in enumerate(alternatives):
            if line is None:
                counts = dict.fromkeys(timeline.COUNTER_NAMES, 0)
                last = (0, 0)
            else:
                use = choice if line.uncertain else None
                counts = timeline.counters(line, use, since=since)
                last = timeline.last_frame(line, use)
            for name in timeline.COUNTER_NAMES:
                values.setdefault(name, []).append(counts[name])
            values.setdefault("LAST_FRAME", []).append(last[0])
            values.setdefault("LAST_COUNTS", []).append(last[1])
            irq[a] |= timeline.irq_causes([counts])
        for name, offset in COUNTERS:
            if sink_drops is not None and carrier in sink_drops and name == "BURSTS":
                program.line(at, "B", base + offset, carrier)
            elif sink_drops is not None and carrier in sink_drops and name == "SINK_DROPS":
                total = values["BURSTS"][0] + values["SINK_DROPS"][0]
                program.line(at, "D", base + offset, total, carrier)
            else:
                program.read(at, base + offset, collapse(values[name]))
        program.read(at, base + LAST_FRAME, collapse(values["LAST_FRAME"]))
        program.read(at, base + LAST_COUNTS, collapse(values["LAST_COUNTS"]))
        program.read(at, base + STATE, admit.state_word(program.control, carrier))
        program.read(at, base + QUOTA, admit.quota_word(program.control, carrier))
        program.read(at, base + BOUND, admit.bound(c.active, program.carriers))
    if sink_drops:
        irq = [v | timeline.IRQ_BURST_DROPPED for v in irq]
    program.read(at, IRQ_STATUS, collapse(irq))
    program.read(at, PAGES_USED, program.control.pages_used())
    program.read(at, OVERRUN_COUNT, 0)


def collapse(values):
    return values[0] if len(set(values)) == 1 else list(values)


def start_program(program, banks_used, sample=0):
    """Identity reads and the coefficient banks."""
    carriers = program.carriers
    info = admit.BUILDS[program.build]
    program.read(sample, 0x0000, RA_ID)
    program.read(sample, BUILD, carriers | info["banks"] << 8 | (info["pool_words"] // 16) << 16)
    taps = coefficient_banks()
    for bank, rate in sorted(banks_used.items()):
        program.coefficients(sample, bank, taps[rate])


def banks_for(cfgs):
    return {c.bank: c.rate for c in cfgs if c.enable}


# CASES


def apb_rules(rng, builds):
    """Every PSLVERR case and every admission rule, without traffic."""
    samples = np.zeros((6000, 2), dtype=np.int64)
    programs = {}
    for build in builds:
        p = Program(build)
        info = admit.BUILDS[build]
        cars, banks = info["carriers"], info["banks"]
        good = carrier_cfg(fmt_of(), 10000.0, 0)
        start_program(p, {0: 2})
        k = 0

        # unmapped and read-only addresses
        for addr in (0x0020, 0x003C, 0x0100, 0x0FFC, tap_addr(banks, 0), tap_addr(banks, 255),
                     tap_addr(3, 0) if banks == 2 else tap_addr(7, 255), 0x3FFC,
                     carrier_reg(cars, 0x00), carrier_reg(cars, 0x50), 0x4400 + 0x100 * 3,
                     carrier_reg(0, 0x20), carrier_reg(0, 0x3C), carrier_reg(0, 0x78),
                     carrier_reg(0, 0xFC), 0x8000, 0xFFFC):
            p.look(k, addr, 1)
            p.write(k, addr, 0x5A5A5A5A, 1)
        for addr in (0x0000, BUILD, SAMPLE_COUNT, PAGES_USED, carrier_reg(0, STATE),
                     carrier_reg(0, QUOTA), carrier_reg(0, LAST_FRAME),
                     carrier_reg(0, LAST_COUNTS), carrier_reg(0, BOUND)):
            p.write(k, addr, 0xFFFFFFFF, 1)
        p.read(k, 0x0000, RA_ID)
        p.read(k, SAMPLE_COUNT, 0)
        p.read(k, COMMAND, 0)

        # strobes
        p.write(k, IRQ_ENABLE, 0x7F, 0)
        p.read(k, IRQ_ENABLE, 0x7F)
        for strobe in (0x0, 0x1, 0x7, 0xE, 0x8):
            p.write(k, IRQ_ENABLE, 0x00, 1, strobe)
            p.write(k, carrier_reg(0, SH_FREQ), 0x12345678, 1, strobe)
        p.read(k, IRQ_ENABLE, 0x7F)
        p.read(k, carrier_reg(0, SH_FREQ), 0)
        p.write(k, IRQ_ENABLE, 0xFFFFFFFF, 0)
        p.read(k, IRQ_ENABLE, 0x7F)
        p.write(k, IRQ_ENABLE, 0, 0)

        # shadow fields and reserved bits
        p.write(k, carrier_reg(0, 0x00), 0xFFFFFFFF, 0)
        p.read(k, carrier_reg(0, 0x00), 0x0000FF37)
        p.write(k, carrier_reg(0, 0x08), 0xFFFFFFFF, 0)
        p.read(k, carrier_reg(0, 0x08), 0x0F0FFF1F)
        p.write(k, carrier_reg(0, 0x0C), 0xFFFFFFFF, 0)
        p.read(k, carrier_reg(0, 0x0C), 0x00FFFFFF)
        p.write(k, carrier_reg(0, 0x10), 0xFFFFFFFF, 0)
        p.read(k, carrier_reg(0, 0x10), 0x07031F1F)
        p.write(k, carrier_reg(0, 0x14), 0xFFFFFFFF, 0)
        p.read(k, carrier_reg(0, 0x14), 0x000FFF3F)
        p.shadow(k, 0, config.CarrierSet(enable=0, num_slots=0, slot_len=0, i_max=0,
                                         replicas=0, seg=0, sync_len=0))

        # COMMAND words
        p.write(k, IRQ_STATUS, 0x7F, 0)
        p.read(k, IRQ_STATUS, 0)
        p.write(k, COMMAND, 0, 1)
        p.write(k, COMMAND, COMMIT | FLUSH, 1)
        if cars == 1:
            for carrier in (1, 2, 3):
                p.write(k, COMMAND, carrier | COMMIT, 1)
                p.write(k, COMMAND, carrier | FLUSH, 1)
        p.read(k, IRQ_STATUS, timeline.IRQ_COMMIT_REFUSED)
        p.write(k, IRQ_ENABLE, timeline.IRQ_COMMIT_REFUSED, 0)
        p.line(k, "I", 1)
        p.write(k, IRQ_STATUS, timeline.IRQ_COMMIT_REFUSED, 0)
        p.read(k, IRQ_STATUS, 0)
        p.line(k, "I", 0)
        p.write(k, IRQ_ENABLE, 0, 0)

        # one rule at a time, each set refused and the nearest admitted set accepted
        k = 64
        rules = [
            (dict(rate=3), dict(rate=2)),
            (dict(num_slots=1), dict(num_slots=2)),
            (dict(num_slots=17), dict(num_slots=16)),
            (dict(slot_len=47, rows=3, cols=6, guard=0), dict(slot_len=48, rows=3, cols=6, guard=0)),
            (dict(slot_len=129), dict(slot_len=128)),
            (dict(guard=9, slot_len=128), dict(guard=8, slot_len=128)),
            (dict(sync_len=15), dict(sync_len=16)),
            (dict(sync_len=33, slot_len=128), dict(sync_len=32, slot_len=128)),
            (dict(rows=0), dict(rows=4, cols=5)),
            (dict(rows=17, cols=1), dict(rows=16, cols=2)),
            (dict(cols=0), dict(cols=5)),
            (dict(rows=1, cols=17), dict(rows=2, cols=16, slot_len=128)),
            (dict(rows=3, cols=5), dict(rows=3, cols=6)),
            (dict(guard=5), dict(guard=4)),
            (dict(replicas=0), dict(replicas=1)),
            (dict(replicas=3), dict(replicas=2)),
            (dict(i_max=0), dict(i_max=1)),
            (dict(i_max=9, slot_len=128), dict(i_max=8, slot_len=128)),
            (dict(seg=2), dict(seg=3)),
            (dict(seg=0), dict(seg=7)),
            (dict(quota=0), dict(quota=1)),
            (dict(quota=info["pool_words"] // 16 + 1), dict(quota=info["pool_words"] // 16)),
        ]
        if banks == 2:
            rules.append((dict(bank=2), dict(bank=1)))
        if cars == 4:
            rules.append((dict(slot_len=48, rows=3, cols=6, guard=0, i_max=5),
                          dict(slot_len=48, rows=3, cols=6, guard=0, i_max=4)))
        tried = 0
        for bad, nearest in rules:
            refused_set = replace(good, **bad)
            accepted_set = replace(good, **nearest)
            if admit.geometry_refusal(accepted_set, banks) is not None:
                raise ScenarioError("%s is not admissible" % (nearest,))
            p.shadow(k, 0, refused_set)
            if p.command(k, 0, settle=True) is None:
                raise ScenarioError("%s was admitted" % (bad,))
            p.read(k, carrier_reg(0, STATE), admit.state_word(p.control, 0))
            p.shadow(k, 0, accepted_set)
            reason = p.command(k, 0)
            if reason is not None:
                raise ScenarioError("%s was refused: %s" % (nearest, reason))
            p.read(k, carrier_reg(0, BOUND), admit.bound(accepted_set, cars))
            # the marker of the first enable waits for a sample, so let samples pass
            k += 64
            tried += 1
            p.shadow(k, 0, replace(accepted_set, enable=0))
            p.command(k, 0)
            k += 64
        if tried < len(rules):
            raise ScenarioError("only %d rules were tried" % tried)

        # W4: the active bound against the new frame period, at the limit and one over
        largest = replace(good, num_slots=16, slot_len=128, rows=14, cols=8, guard=0, i_max=8)
        p.shadow(k, 0, largest)
        if p.command(k, 0) is not None:
            raise ScenarioError("the largest set was refused")
        active = admit.bound(largest, cars)
        k += 64
        below, limit = w4_pair(good, active)
        p.shadow(k, 0, below)
        if p.command(k, 0) != admit.ACTIVE_BOUND:
            raise ScenarioError("the set below the active bound was not refused for it")
        p.shadow(k, 0, limit)
        if p.command(k, 0) is not None:
            raise ScenarioError("the set at the active bound was refused")
        k += 64
        p.read(k, carrier_reg(0, BOUND), admit.bound(limit, cars))

        # a FLUSH is not held to the active bound
        p.shadow(k, 0, largest)
        p.command(k, 0)
        k += 64
        p.shadow(k, 0, below)
        if p.command(k, 0, commit=False, flush=True) is not None:
            raise ScenarioError("the flush was refused")
        k += 64

        # a COMMIT while DRAINING, a FLUSH in DRAINING and a shadow write in PENDING
        moved = replace(below, freq=below.freq ^ 0x100000)
        p.shadow(k, 0, moved)
        p.command(k, 0, settle=False)
        p.read(k, carrier_reg(0, STATE), admit.state_word(p.control, 0, marker_due=True))
        p.write(k, COMMAND, COMMIT, 1)
        p.control.car[0].state = admit.DRAINING
        back = replace(moved, freq=below.freq)
        p.write(k, carrier_reg(0, SH_FREQ), back.freq, 0)
        p.control.car[0].shadow = back
        reason = p.control.command(0, False, True)
        p.write(k, COMMAND, FLUSH, int(reason is not None))
        p.read(k, carrier_reg(0, STATE), admit.state_word(p.control, 0, marker_due=True))
        p.write(k, carrier_reg(0, SH_FREQ), 0, 1)
        p.write(k, COMMAND, COMMIT, 1)
        p.control.apply(0)
        p.control.drained(0)
        k += 64
        p.read(k, carrier_reg(0, STATE), admit.state_word(p.control, 0))

        # bank locks
        p.write(k, tap_addr(0, 7), 1, 1)
        p.write(k, tap_addr(1, 7), 0x3FFFF, 0)
        p.read(k, tap_addr(1, 7), 0xFFFFFFFF)
        p.write(k, tap_addr(1, 8), 0x1FFFF, 0)
        p.read(k, tap_addr(1, 8), 0x1FFFF)
        p.shadow(k, 0, replace(below, enable=0))
        p.command(k, 0)
        k += 64
        p.write(k, tap_addr(0, 7), 5, 0)
        p.read(k, tap_addr(0, 7), 5)

        # the pool, with two carriers where the build has them
        pages = info["pool_words"] // 16
        if cars > 1:
            p.shadow(k, 1, replace(good, quota=pages - 20, bank=1))
            if p.command(k, 1) is not None:
                raise ScenarioError("carrier 1 was refused")
            p.read(k, PAGES_USED, pages - 20)
            k += 64
            p.shadow(k, 0, replace(good, quota=21))
            if p.command(k, 0) != admit.POOL:
                raise ScenarioError("the pool sum was not refused")
            p.shadow(k, 0, replace(good, quota=20))
            if p.command(k, 0) is not None:
                raise ScenarioError("the full pool was refused")
            p.read(k, PAGES_USED, pages)
            k += 64
        p.read(k, IRQ_STATUS, timeline.IRQ_COMMIT_REFUSED)
        p.read(len(samples), SAMPLE_COUNT, len(samples))
        programs[build] = p

    case = Case("apb_rules", samples, [], programs, silent=(0,))
    case.spacing = {b: 64 for b in builds}
    case.options = ["+drain=20000"]
    case.drain = 20000
    case.truth = ["# every PSLVERR case and admission rule; %s" % ", ".join(
        "%s %d refused commands" % (b, programs[b].refused) for b in builds)]
    return case


def w4_pair(good, active):
    """Two sets at 2,400 sym/s: the largest frame period below the active bound, and the
    smallest at or above it."""
    below = limit = None
    for slots in range(2, 17):
        for slot_len in range(48, 129):
            cfg = replace(good, rate=0, num_slots=slots, slot_len=slot_len, rows=4, cols=5,
                          guard=4, i_max=1)
            if admit.geometry_refusal(cfg, 2) is not None:
                continue
            value = admit.period(cfg)
            if value < active and (below is None or value > admit.period(below)):
                below = cfg
            if value >= active and (limit is None or value < admit.period(limit)):
                limit = cfg
    return below, limit


# TRAFFIC CASES

@dataclass
class Plan:
    """One carrier: the set and bursts of each traffic frame, after the RETUNE frame of the
    enabling commit. A frame whose set changes a channelizer field is dropped as RETUNE, so
    its bursts are sent but never required."""
    carrier: int
    frames: list                      # (cfg, bursts) per traffic frame
    level_dbfs: float = -24.0
    required: dict = field(default_factory=dict)   # frame index: burst indices, all by default


def layout(plans, gap, count=None):
    """Marks: mark 0 starts the RETUNE frame, mark j + 1 traffic frame j."""
    count = count or max(len(p.frames) for p in plans)
    offsets = [cfg.offset for p in plans for cfg, _ in p.frames]
    first = ALIGN * math.ceil(SETTLE / ALIGN)
    marks = [first, first + ALIGN * math.ceil((max(offsets) + 256) / ALIGN)]
    for j in range(count - 1):
        longest = max(input_frame(p.frames[min(j, len(p.frames) - 1)][0]) for p in plans)
        marks.append(marks[-1] + ALIGN * math.ceil((longest + gap) / ALIGN))
    return marks


def gap_sample(marks, j, gap, offset):
    """A host event between traffic frames j - 1 and j, in the middle of the gap."""
    return ALIGN * ((marks[j + 1] + offset - gap // 2) // ALIGN)


def case_length(plans, marks):
    return max(marks[j + 1] + cfg.offset + input_frame(cfg)
               for p in plans for j, (cfg, _) in enumerate(p.frames)) + 512


def air_of(plans):
    frames = {}
    for plan in plans:
        per_mark = [None]
        for cfg, bursts in plan.frames:
            per_mark.append(Air(cfg, air_lead(cfg), bursts, plan.level_dbfs)
                            if bursts else None)
        frames[plan.carrier] = per_mark
    return frames


def standard_host(program, plans, marks, gap, sample=0, coefficients=True):
    """Coefficients, the enabling commits before the first sample, and a commit in the gap
    before every traffic frame whose set differs from the one before."""
    cfgs = [cfg for p in plans for cfg, _ in p.frames]
    if coefficients:
        start_program(program, banks_for(cfgs), sample)
    for plan in plans:
        program.set_carrier(sample, plan.carrier, plan.frames[0][0])
    for plan in plans:
        for j in range(1, len(plan.frames)):
            cfg, before = plan.frames[j][0], plan.frames[j - 1][0]
            if cfg != before:
                k = gap_sample(marks, j, gap, min(cfg.offset, before.offset))
                if program.set_carrier(k, plan.carrier, cfg) is not None:
                    raise ScenarioError("carrier %d: the commit before frame %d was refused"
                                        % (plan.carrier, j))


def frame_at(line, marks, j, cfg):
    start = marks[j + 1] + cfg.offset
    for frame in line.frames:
        if start <= frame.first_stamp < start + ALIGN:
            return frame
    return None


def score(case, plans, marks, choice=None):
    errors = []
    for plan in plans:
        line = case.lines[plan.carrier]
        results = line.frame_results(choice)
        for j, (cfg, bursts) in enumerate(plan.frames):
            required = plan.required.get(j, range(len(bursts)))
            frame = frame_at(line, marks, j, cfg)
            if frame is None or frame.bank is None:
                if list(required) and bursts:
                    errors.append("carrier %d frame %d was not collected" % (plan.carrier, j))
                continue
            got = [x.bits for x in results[frame.number].accepted]
            for index in required:
                if not any(np.array_equal(bursts[index].payload, g) for g in got):
                    errors.append("carrier %d frame %d: burst %d in slots %s not delivered"
                                  % (plan.carrier, j, index, bursts[index].slots))
            for g in got:
                if not any(np.array_equal(b.payload, g) for b in bursts):
                    errors.append("carrier %d frame %d: a delivered burst was never sent"
                                  % (plan.carrier, j))
    return errors


def model(case, programs, marks):
    """Timelines of every carrier from the host events, which must agree across builds."""
    builds = list(programs)
    reference = programs[builds[0]].events
    for build in builds[1:]:
        for carrier, events in programs[build].events.items():
            if carrier in reference and events != reference[carrier]:
                raise ScenarioError("carrier %d gets other host events in the %s build"
                                    % (carrier, build))
    taps = coefficient_banks()
    lines = {}
    for carrier, events in reference.items():
        if not events:
            continue
        banks = {e.cfg.bank: taps[e.cfg.rate] for e in events if e.cfg.enable}
        lines[carrier] = timeline.run(case.samples, marks, carrier, events, banks)
    case.lines = lines


def truth_lines(case, plans, marks):
    rows = []
    for plan in plans:
        for j, (cfg, bursts) in enumerate(plan.frames):
            for burst in bursts:
                rows.append("carrier %d traffic frame %d (mark %d) slots %s delta %.3f offset %.4f "
                            "power %.1f dB" % (plan.carrier, j, marks[j + 1], burst.slots,
                                               burst.delta, burst.offset, burst.power_db))
    for carrier, line in sorted(case.lines.items()):
        for frame in line.frames:
            text = "carrier %d frame %d at stamp %d: status %d" % (carrier, frame.number,
                                                                  frame.first_stamp, frame.status)
            result = line.results.get(frame.number)
            if result is not None:
                text += ", %d passes, %d visits, %d candidates, %d decodes, %d errors, " \
                        "%d duplicates, %d cancellations" % (
                            result.passes, len(result.visits), result.candidates, result.decodes,
                            result.errors, result.duplicates, result.cancellations)
            rows.append(text)
        for item in line.uncertain:
            rows.append("carrier %d frame %d: %d alternatives (flushed after 0 .. %d steps, or "
                        "not flushed)" % (carrier, item.number, len(item.options),
                                          len(item.options) - 2))
    return rows


def finish(name, plans, marks, programs, rng, gap, noise_rate=2, closing=True,
           sink_drops=None, groups="exact", samples=None):
    length = case_length(plans, marks)
    if samples is None:
        samples = synthesize(air_of(plans), marks, length, rng, noise_for(noise_rate))
    case = Case(name, samples, marks, programs, groups=groups)
    model(case, programs, marks)
    choice_sets = None
    uncertain = [(c, item) for c, line in case.lines.items() for item in line.uncertain]
    if len(uncertain) > 1 and groups == "tied":
        raise ScenarioError("a tied case takes one uncertain frame")
    if uncertain and groups == "tied":
        carrier, item = uncertain[0]
        choice_sets = [[a] for a in range(len(item.options))]
    errors = score(case, plans, marks, [len(i.options) - 1 for _, i in uncertain] if uncertain else None)
    if errors:
        raise ScenarioError("; ".join(errors))
    for build, program in programs.items():
        sets = {c: [e.cfg for e in events] for c, events in program.events.items()}
        case.spacing[build] = min_spacing(sets, build)
        if closing:
            closing_reads(program, case, len(samples), choice_sets, sink_drops=sink_drops)
    carriers = min(len(case.lines), max(admit.BUILDS[b]["carriers"] for b in programs))
    longest = 0
    for line in case.lines.values():
        for frame in line.frames:
            result = line.results.get(frame.number)
            if result is not None:
                longest = max(longest, len(result.visits) * (
                    admit.step_cycles(frame.cfg.slot_len, frame.cfg.block_length)
                    + (carriers - 1) * admit.S_MAX))
    case.drain = longest + DRAIN_MARGIN
    case.truth = truth_lines(case, plans, marks)
    return case


def bursts_in(fmt, rng, slot_sets, **kwargs):
    return [traffic.make_burst(fmt, rng, slots, **kwargs) for slots in slot_sets]


def one_carrier_plan(rng, count=3, slots=4, slot_len=64, rows=8, cols=5, replicas=2, freq=20000.0,
                     **settings):
    fmt = fmt_of(9600, slots=slots, slot_len=slot_len, rows=rows, cols=cols, replicas=replicas)
    cfg = carrier_cfg(fmt, freq, 0, **settings)
    pairs = [(0, 2), (1, 3), (0, 3), (1, 2)] if replicas == 2 else [(0,), (1,), (2,), (3,)]
    frames = [(cfg, bursts_in(fmt, rng, [pairs[j % 4]])) for j in range(count)]
    return Plan(0, frames), fmt, cfg


def counters_irq(rng, builds):
    """Counters, IRQ_STATUS and irq read at quiet points between frames, with clears."""
    gap = 4096
    plan, fmt, cfg = one_carrier_plan(rng, count=3)
    bad = traffic.make_burst(fmt, rng, (1, 2))
    bad.payload[20] ^= 1       # sent with a wrong CRC, so judged CRC wherever it is decoded
    bad_m, bad_a = air.burst_symbols(fmt, bad.payload)
    bad.m, bad.a = bad_m, bad_a
    bad.payload[20] ^= 1
    plan.frames[1] = (cfg, plan.frames[1][1] + [bad])
    plan.required[1] = [0]
    marks = layout([plan], gap)
    programs = {}
    for build in builds:
        p = Program(build)
        standard_host(p, [plan], marks, gap)
        p.write(0, IRQ_ENABLE, timeline.IRQ_FRAME_DONE | timeline.IRQ_FRAME_DROPPED, 0)
        programs[build] = p
    case = finish("counters_irq", [plan], marks, programs, rng, gap, closing=False)
    line = case.lines[0]
    window = gap // 2 - 256
    for build, p in programs.items():
        cleared = {}
        irq_clear_at = None
        for j in range(1, 4):
            at = ALIGN * ((marks[j] + cfg.offset - 256) // ALIGN)
            if not timeline.settled_before(line, at, window):
                raise ScenarioError("no quiet point before traffic frame %d" % j)
            until = [f for f in line.frames if f.first_stamp < at]
            counts = counts_of(line, until, cleared)
            base = CAR_BASE
            for name, offset in COUNTERS:
                p.read(at, base + offset, counts[name])
            p.read(at, SAMPLE_COUNT, at)
            last = last_of(line, until)
            p.read(at, base + LAST_FRAME, last[0])
            p.read(at, base + LAST_COUNTS, last[1])
            since = [f for f in until if irq_clear_at is None or f.first_stamp >= irq_clear_at]
            causes = timeline.irq_causes([counts_of(line, since, {})])
            enabled = timeline.IRQ_FRAME_DONE | timeline.IRQ_FRAME_DROPPED
            p.read(at, IRQ_STATUS, causes)
            p.line(at, "I", int(bool(causes & enabled)))
            # clear FRAMES and CANDIDATES by writes, and the sticky causes
            p.write(at, base + COUNTER["FRAMES"], 0x1234, 0)
            p.write(at, base + COUNTER["CANDIDATES"], 0, 0)
            p.read(at, base + COUNTER["FRAMES"], 0)
            p.write(at, IRQ_STATUS, 0x7F, 0)
            p.read(at, IRQ_STATUS, 0)
            p.line(at, "I", 0)
            cleared = {"FRAMES": until, "CANDIDATES": until}
            irq_clear_at = at
        closing_reads_after(p, case, len(case.samples), line, cleared, irq_clear_at)
    return case


def counts_of(line, frames, cleared):
    """Counts over frames, less those of the frames before a clear of a counter."""
    def over(subset):
        fake = timeline.Timeline(line.carrier, subset, line.ends, dict(line.results))
        return timeline.counters(fake)
    counts = over(frames)
    for name, before in cleared.items():
        counts[name] -= over(before)[name]
    return counts


def last_of(line, frames):
    fake = timeline.Timeline(line.carrier, list(frames), line.ends, dict(line.results))
    return timeline.last_frame(fake)


def closing_reads_after(p, case, at, line, cleared, irq_clear_at):
    counts = counts_of(line, line.frames, cleared)
    for name, offset in COUNTERS:
        p.read(at, CAR_BASE + offset, counts[name])
    last = timeline.last_frame(line)
    p.read(at, CAR_BASE + LAST_FRAME, last[0])
    p.read(at, CAR_BASE + LAST_COUNTS, last[1])
    later = counts_of(line, [f for f in line.frames if f.first_stamp >= irq_clear_at], {})
    p.read(at, IRQ_STATUS, timeline.irq_causes([later]))
    p.read(at, SAMPLE_COUNT, len(case.samples))


# COUNTER EDGES

EDGE_TIMEOUT = 4000000  # cycles from arming a group to its event
IRQ_CAUSE = {"FRAMES": timeline.IRQ_FRAME_DONE, "FRAMES_DROPPED": timeline.IRQ_FRAME_DROPPED,
             "SINK_DROPS": timeline.IRQ_BURST_DROPPED}
PROBE_EVENT = {"accept": "TOP.rdm_ra_top.evt.accept_valid",
               "cancel": "TOP.rdm_ra_top.evt.cancel_valid",
               "store_sat": "TOP.rdm_ra_top.evt.store_sat_valid"}
# Cycles from the reference the harness waits on to the cycle in which the event reaches
# control: a sample and the sink's last word reach it one cycle later, and IRQ_STATUS and irq
# show it one cycle after it.
REFERENCE_LEAD = {"sample": 1, "last_taken": 1, "irq": -1}
# Access phases, from the cycle the event reaches control, of the three reads and three clears
# of a counter: around the cycle its count is seen at the ports, or around the event itself.
PORT_PHASES = (0, 1, 2)
CONTROL_PHASES = (-1, 0, 1)


@dataclass
class Edge:
    """One counter event in time order: the reference it is timed on and the counters it
    increments."""
    reference: str
    counters: tuple
    sample: int = None       # sample at which its group is armed, when it starts a chain


class EdgeTasks:
    """The reads and clears still to place around events, and the host's view of the counts."""

    def __init__(self, names, phases):
        self.tasks = {name: [(kind, phase) for kind in ("read", "clear") for phase in phases[name]]
                      for name in names}
        self.count = dict.fromkeys(timeline.COUNTER_NAMES, 0)
        self.count["SAMPLE_COUNT"] = 0
        self.count["OVERRUN_COUNT"] = 0
        self.log = []

    def left(self):
        return {name: len(tasks) for name, tasks in self.tasks.items() if tasks}

    def place(self, program, edges):
        """Groups on the edges, in order: each edge takes the next task of the first of its
        counters that has one. A chain starts at each edge with a sample and counts occurrences
        of its reference from the end of the group before."""
        chain_sample = None
        seen = {}
        for edge in edges:
            if edge.sample is not None:
                chain_sample = edge.sample
                seen = {}
            seen[edge.reference] = seen.get(edge.reference, 0) + 1
            name = next((n for n in edge.counters if self.tasks.get(n)), None)
            if name is None or chain_sample is None:
                self.bump(edge.counters)
                continue
            kind, phase = self.tasks[name].pop(0)
            occurrence = seen[edge.reference]
            seen = {}
            signal = PROBE_EVENT.get(edge.reference, edge.reference)
            if edge.reference == "irq":
                # irq follows this counter's cause alone, cleared before the group is armed and,
                # for the first group of a chain, before the accesses that start its event
                setup = [(chain_sample, "W", IRQ_STATUS, 0x7F, 0),
                         (chain_sample, "W", IRQ_ENABLE, IRQ_CAUSE[name], 0)]
                where = len(program.lines)
                if edge.sample is not None:
                    where = next((n for n, entry in enumerate(program.lines)
                                  if entry[0] == chain_sample), where)
                program.lines[where:where] = setup
                if occurrence != 1:
                    raise ScenarioError("an irq group must wait for the first event after it")
            offset = phase + REFERENCE_LEAD.get(edge.reference, 0)
            program.line(chain_sample, "T", signal, 1, EDGE_TIMEOUT, offset, occurrence)
            before = self.count[name]
            self.bump(edge.counters)
            if kind == "read":
                program.read(chain_sample, counter_addr(name), before + (1 if phase >= 1 else 0))
            else:
                program.write(chain_sample, counter_addr(name), 0, 0)
                self.count[name] = 1 if phase <= 0 else 0
                program.read(chain_sample, counter_addr(name), self.count[name])
            self.log.append("%s %s at %+d from the event on %s (occurrence %d), count before %d"
                            % (name, kind, phase, signal, occurrence, before))

    def bump(self, counters):
        for name in counters:
            self.count[name] += 1


def counter_addr(name):
    return SAMPLE_COUNT if name == "SAMPLE_COUNT" else carrier_reg(0, COUNTER[name])


def frame_edges(frame, result):
    """SIC events of a frame in order: each judged burst, then the copies cancelled for it."""
    edges = []
    replicas = frame.cfg.replicas
    if result.cancellations != replicas * result.decodes:
        raise ScenarioError("frame %d: %d cancellations for %d decodes" % (frame.number,
                                                                         result.cancellations,
                                                                         result.decodes))
    for judged in result.judged:
        names = ["CANDIDATES"]
        if judged.outcome in (acc.CRC, acc.HEADER):
            names.insert(0, "ERRORS")
        if judged.outcome == acc.DUPLICATE:
            names.insert(0, "DUPLICATES")
        edges.append(Edge("accept", tuple(names)))
        if judged.outcome == acc.OK:
            edges += [Edge("cancel", ("CANCELLATIONS",)) for _ in range(replicas)]
    return edges


def closing_counts(p, at, tasks):
    for name, offset in COUNTERS:
        p.read(at, carrier_reg(0, offset), tasks.count[name])
    p.read(at, SAMPLE_COUNT, tasks.count["SAMPLE_COUNT"])
    p.read(at, OVERRUN_COUNT, tasks.count["OVERRUN_COUNT"])


def counter_edges_ports(rng, builds):
    """Reads and clears of the counters seen at the ports, in the cycle before, of and after
    the cycle their event is seen: SAMPLE_COUNT on samples, FRAMES_DROPPED on the RETUNE frame
    and flushed frames, BURSTS on the sink's last words and FRAMES on frames leaving SIC."""
    gap = 1024
    plan, fmt, cfg = one_carrier_plan(rng, count=6, slots=2, slot_len=48, rows=4, cols=6)
    plan.frames = [(cfg, bursts_in(fmt, rng, [(0, 1)])) for _ in range(6)]
    cuts = 5
    cut_period = ALIGN * math.ceil((cfg.offset + 128) / ALIGN)
    marks = layout([plan], gap)
    # flushed frames between the RETUNE frame and the traffic, each cut 64 samples after its
    # first sample
    shift = ALIGN * math.ceil((cfg.offset + 1024 + cuts * cut_period) / ALIGN)
    cut_marks = [marks[0] + ALIGN * math.ceil((cfg.offset + 512) / ALIGN) + n * cut_period
                 for n in range(cuts)]
    marks = [marks[0]] + cut_marks + [m + shift for m in marks[1:]]
    flushes = [m + cfg.offset + 64 for m in cut_marks]
    traffic_marks = marks[1 + cuts:]
    sample_checks = (40, 41, 42)
    programs = {}
    for build in builds:
        p = Program(build)
        standard_host(p, [plan], [marks[0]] + traffic_marks, gap)
        for at in flushes:
            p.command(at, 0, commit=False, flush=True)
        programs[build] = p
    layout_marks = [marks[0]] + traffic_marks
    length = case_length([plan], layout_marks)
    samples = synthesize(air_of([plan]), layout_marks, length, rng, noise_for(2))
    case = Case("counter_edges_ports", samples, marks, programs)
    model(case, programs, marks)
    line = case.lines[0]
    statuses = [f.status for f in line.frames]
    expected = [seq.RETUNE] + [seq.CUT] * cuts + [seq.DONE] * len(plan.frames)
    if statuses != expected:
        raise ScenarioError("frame statuses %s" % statuses)
    errors = score(case, [plan], layout_marks)
    if errors:
        raise ScenarioError("; ".join(errors))
    quiet = ALIGN * ((traffic_marks[0] + cfg.offset - 256) // ALIGN)
    for build, p in programs.items():
        names = ("SAMPLE_COUNT", "FRAMES_DROPPED", "BURSTS", "FRAMES")
        tasks = EdgeTasks(names, dict.fromkeys(names, PORT_PHASES))
        # SAMPLE_COUNT is read-only, so it is read three times and never cleared
        tasks.tasks["SAMPLE_COUNT"] = [("read", phase) for phase in PORT_PHASES]
        edges = [Edge("sample", ("SAMPLE_COUNT",), sample=k) for k in sample_checks]
        tasks.count["SAMPLE_COUNT"] = sample_checks[0]
        arm = [marks[0] + cfg.offset - 256] + flushes
        results = line.frame_results()
        for frame in line.frames:
            if frame.bank is None:
                edges.append(Edge("irq", ("FRAMES_DROPPED",), sample=arm.pop(0)))
                continue
            packets = len(out.packets(0, results[frame.number].items))
            edges += [Edge("last_taken", ("BURSTS",)) for _ in range(packets)]
            edges.append(Edge("irq", ("FRAMES",)))
        first = next(e for e in edges if e.reference == "last_taken")
        first.sample = quiet
        tasks.place(p, edges)
        if tasks.left():
            raise ScenarioError("reads and clears left unplaced: %s" % tasks.left())
        p.write(len(samples), IRQ_STATUS, 0x7F, 0)
        totals = timeline.counters(line)
        for name in ("CANDIDATES", "ERRORS", "DUPLICATES", "CANCELLATIONS", "SINK_DROPS",
                     "SATURATIONS"):
            tasks.count[name] = totals[name]
        tasks.count["SAMPLE_COUNT"] = len(samples)
        closing_counts(p, len(samples), tasks)
        case.truth += ["# %s: %s" % (build, entry) for entry in tasks.log]
    case.spacing = {build: min_spacing({0: [cfg]}, build) for build in programs}
    visits = max(len(line.results[f.number].visits) for f in line.frames if f.bank is not None)
    case.drain = DRAIN_MARGIN + visits * admit.step_cycles(cfg.slot_len, cfg.block_length)
    case.truth = truth_lines(case, [plan], layout_marks) + case.truth
    return case


def counter_edges_sink(rng, builds):
    """Reads and clears of SINK_DROPS in the cycle before, of and after IRQ_STATUS shows a
    packet dropped at the pool, with a quota of one page and the sink stalled over five
    frames. The model does not say which packets the pool drops, so the groups take the first
    six drops in turn, and BURSTS and SINK_DROPS are closed against the packets received."""
    gap = 2048
    plan, fmt, cfg = one_carrier_plan(rng, count=6, quota=1)
    for j in range(6):
        plan.frames[j] = (cfg, bursts_in(fmt, rng, [(0, 2), (1, 3)]))
    marks = layout([plan], gap)
    programs = {}
    for build in builds:
        p = Program(build)
        standard_host(p, [plan], marks, gap)
        programs[build] = p
    case = finish("counter_edges_sink", [plan], marks, programs, rng, gap, closing=False,
                  sink_drops={0})
    stall_until = marks[6] + cfg.offset + input_frame(cfg) // 2
    case.stalls = [(marks[1], 1000, stall_until)]
    case.options.append("+sink_drops=1")
    packets = len(case.lines[0].packets())
    quiet = ALIGN * ((marks[1] + cfg.offset - 256) // ALIGN)
    totals = timeline.counters(case.lines[0])
    for build, p in programs.items():
        tasks = EdgeTasks(("SINK_DROPS",), {"SINK_DROPS": PORT_PHASES})
        edges = [Edge("irq", ("SINK_DROPS",)) for _ in range(6)]
        edges[0].sample = quiet
        tasks.place(p, edges)
        at = len(case.samples)
        p.write(at, IRQ_STATUS, 0x7F, 0)
        for name, offset in COUNTERS:
            if name == "BURSTS":
                p.line(at, "B", carrier_reg(0, offset), 0)
            elif name == "SINK_DROPS":
                # drops after the sixth, which the last group cleared
                p.line(at, "D", carrier_reg(0, offset), packets - len(edges), 0)
            else:
                p.read(at, carrier_reg(0, offset), totals[name])
        p.read(at, SAMPLE_COUNT, at)
        p.read(at, OVERRUN_COUNT, 0)
        case.truth += ["# %s: %s" % (build, entry) for entry in tasks.log]
    return case


def counter_edges_control(rng, builds):
    """Reads and clears of CANDIDATES, ERRORS, CANCELLATIONS and SATURATIONS in the cycle
    before, of and after the cycle their event reaches control, timed on the event interface
    of the probe build (evt.accept_valid, evt.cancel_valid and evt.store_sat_valid)."""
    gap = 2048
    plan, fmt, cfg = one_carrier_plan(rng, count=4, shift=0)
    plan.level_dbfs = -12.0
    for j in range(4):
        good = traffic.make_burst(fmt, rng, (0, 2))
        bad = traffic.make_burst(fmt, rng, (1, 3),
                                 payload=header_payload(fmt, rng, 2, 1, 3, crc_error=True))
        plan.frames[j] = (cfg, [good, bad])
        plan.required[j] = [0]
    marks = layout([plan], gap)
    programs = {}
    for build in builds:
        p = Program(build)
        standard_host(p, [plan], marks, gap)
        programs[build] = p
    case = finish("counter_edges_control", [plan], marks, programs, rng, gap, closing=False)
    line = case.lines[0]
    results = line.frame_results()
    collected = [f for f in line.frames if f.bank is not None]
    quiet = ALIGN * ((marks[1] + cfg.offset - 256) // ALIGN)
    names = ("SATURATIONS", "CANDIDATES", "ERRORS", "CANCELLATIONS")
    totals = timeline.counters(line)
    for build, p in programs.items():
        tasks = EdgeTasks(names, dict.fromkeys(names, CONTROL_PHASES))
        # stored saturations of the first traffic frame come before any SIC event, and those
        # of later frames may fall among them, so they are only counted
        edges = [Edge("store_sat", ("SATURATIONS",)) for _ in range(collected[0].saturations)]
        if not edges:
            raise ScenarioError("no stored sample of the first frame saturated")
        edges[0].sample = quiet
        for frame in collected:
            edges += frame_edges(frame, results[frame.number])
        tasks.place(p, edges)
        if tasks.left():
            raise ScenarioError("reads and clears left unplaced: %s" % tasks.left())
        tasks.count["SATURATIONS"] += sum(f.saturations for f in collected[1:]) + sum(
            results[f.number].sub_saturations for f in collected)
        for name in ("FRAMES", "FRAMES_DROPPED", "BURSTS", "SINK_DROPS", "DUPLICATES"):
            tasks.count[name] = totals[name]
        tasks.count["SAMPLE_COUNT"] = len(case.samples)
        closing_counts(p, len(case.samples), tasks)
        case.truth += ["# %s: %s" % (build, entry) for entry in tasks.log]
    return case


def duplicate_pair(fmt, rng, own, twin):
    """Two copies of one burst whose timing and offset differ, so that the twin cancellation
    of the first decode misses the second copy."""
    payload = air.random_payload(fmt, rng, (own, twin))
    first = traffic.make_burst(fmt, rng, (own,), payload=payload, delta=-2.0, offset=0.06)
    second = traffic.make_burst(fmt, rng, (twin,), payload=payload, delta=2.5, offset=-0.07)
    return [first, second]


def counter_edges_duplicates(rng, builds):
    """Reads and clears of DUPLICATES in the cycle before, of and after the cycle a DUP
    outcome reaches control, timed on evt.accept_valid of the probe build."""
    gap = 2048
    for attempt in range(10):
        plan, fmt, cfg = one_carrier_plan(rng, count=4, i_max=3)
        for j in range(4):
            plan.frames[j] = (cfg, duplicate_pair(fmt, rng, 1, 3) + duplicate_pair(fmt, rng, 0, 2))
            plan.required[j] = []
        marks = layout([plan], gap)
        programs = {}
        for build in builds:
            p = Program(build)
            standard_host(p, [plan], marks, gap)
            programs[build] = p
        case = finish("counter_edges_duplicates", [plan], marks, programs, rng, gap,
                      closing=False)
        line = case.lines[0]
        results = line.frame_results()
        collected = [f for f in line.frames if f.bank is not None]
        if sum(results[f.number].duplicates for f in collected) >= 6:
            break
    else:
        raise ScenarioError("no draw gave six duplicates")
    quiet = ALIGN * ((marks[1] + cfg.offset - 256) // ALIGN)
    totals = timeline.counters(line)
    for build, p in programs.items():
        tasks = EdgeTasks(("DUPLICATES",), {"DUPLICATES": CONTROL_PHASES})
        edges = []
        for frame in collected:
            edges += frame_edges(frame, results[frame.number])
        edges[0].sample = quiet
        tasks.place(p, edges)
        if tasks.left():
            raise ScenarioError("reads and clears left unplaced: %s" % tasks.left())
        for name in timeline.COUNTER_NAMES:
            if name != "DUPLICATES":
                tasks.count[name] = totals[name]
        tasks.count["SAMPLE_COUNT"] = len(case.samples)
        closing_counts(p, len(case.samples), tasks)
        case.truth += ["# draw %d" % attempt]
        case.truth += ["# %s: %s" % (build, entry) for entry in tasks.log]
    return case


# RECONFIGURATION

def sic_commit(rng, builds):
    """A commit of SIC-only fields in the gap loses no frame; the next frame has the new set."""
    gap = 2048
    plan, fmt, cfg = one_carrier_plan(rng, count=3)
    other = replace(cfg, i_max=3, det_thr=190, seg=5, shift=3, guard=cfg.guard, quota=6)
    plan.frames[1] = (other, plan.frames[1][1])
    plan.frames[2] = (other, plan.frames[2][1])
    marks = layout([plan], gap)
    programs = {}
    for build in builds:
        p = Program(build)
        standard_host(p, [plan], marks, gap)
        programs[build] = p
    case = finish("sic_commit", [plan], marks, programs, rng, gap)
    statuses = [f.status for f in case.lines[0].frames]
    if statuses != [seq.RETUNE, seq.DONE, seq.DONE, seq.DONE]:
        raise ScenarioError("frame statuses %s" % statuses)
    return case


def retune(rng, builds):
    """A commit of a new frequency and bank drops exactly the first frame under it (RETUNE)."""
    gap = 2048
    plan, fmt, cfg = one_carrier_plan(rng, count=3)
    moved = replace(cfg, freq=tx.word_from_frequency(-45000.0) & 0xFFFFFFFF, bank=1)
    plan.frames[1] = (moved, plan.frames[1][1])
    plan.frames[2] = (moved, plan.frames[2][1])
    plan.required[1] = []
    marks = layout([plan], gap)
    programs = {}
    for build in builds:
        p = Program(build)
        standard_host(p, [plan], marks, gap)
        programs[build] = p
    case = finish("retune", [plan], marks, programs, rng, gap)
    statuses = [f.status for f in case.lines[0].frames]
    if statuses != [seq.RETUNE, seq.DONE, seq.RETUNE, seq.DONE]:
        raise ScenarioError("frame statuses %s" % statuses)
    return case


def commit_inside(rng, builds):
    """A commit while a frame is collected takes effect at the next frame boundary."""
    gap = 2048
    plan, fmt, cfg = one_carrier_plan(rng, count=3)
    other = replace(cfg, det_thr=196, i_max=3, seg=6)
    plan.frames[2] = (other, plan.frames[2][1])
    marks = layout([plan], gap)
    inside = ALIGN * ((marks[2] + cfg.offset + input_frame(cfg) // 2) // ALIGN)
    programs = {}
    for build in builds:
        p = Program(build)
        start_program(p, banks_for([cfg]))
        p.set_carrier(0, 0, cfg)
        p.set_carrier(inside, 0, other)
        p.read(inside, carrier_reg(0, STATE), admit.state_word(p.control, 0, collecting=True) & ~3
               | admit.PENDING, 0)
        programs[build] = p
    case = finish("commit_inside", [plan], marks, programs, rng, gap)
    frames = case.lines[0].frames
    if [f.cfg for f in frames[1:]] != [cfg, cfg, other]:
        raise ScenarioError("the commit did not wait for the frame boundary")
    return case


INJECTION_DELAY = 128   # input samples from the last sample of a frame to the injection sample
                        # of a channelizer change committed while it was collected


def commit_retune_inside(rng, builds):
    """A commit of a new frequency and bank while a frame is collected. The frame finishes under
    the old set, the next one is RETUNE, and the one after it is resolved under the new set with
    the channelizer restarted at the injection sample, which lies INJECTION_DELAY input samples
    after the stamp of the last sample of the frame in collection."""
    gap = 2048
    plan, fmt, cfg = one_carrier_plan(rng, count=3)
    moved = replace(cfg, freq=tx.word_from_frequency(-45000.0) & 0xFFFFFFFF, bank=1)
    plan.frames[1] = (moved, plan.frames[1][1])
    plan.frames[2] = (moved, plan.frames[2][1])
    plan.required[1] = []
    marks = layout([plan], gap)
    inside = ALIGN * ((marks[1] + cfg.offset + input_frame(cfg) // 2) // ALIGN)

    # the frame in collection at the commit, as the old set alone would collect it
    before = Program(builds[0])
    start_program(before, banks_for([cfg, moved]))
    before.set_carrier(0, 0, cfg)
    probe = Case("commit_retune_inside", synthesize(air_of([plan]), marks,
                                                    case_length([plan], marks), rng,
                                                    noise_for(2)), marks, {builds[0]: before})
    model(probe, {builds[0]: before}, marks)
    line = probe.lines[0]
    frame = frame_at(line, marks, 0, cfg)
    if frame is None or not frame.first_stamp < inside <= line.ends[frame.number]:
        raise ScenarioError("the commit is not inside traffic frame 0")
    injection = line.ends[frame.number] + INJECTION_DELAY

    programs = {}
    for build in builds:
        p = Program(build)
        start_program(p, banks_for([cfg, moved]))
        p.set_carrier(0, 0, cfg)
        pending = admit.state_word(p.control, 0, collecting=True) & ~3 | admit.PENDING
        p.shadow(inside, 0, moved)
        p.command(inside, 0, event_sample=injection)
        p.read(inside, carrier_reg(0, STATE), pending, 0)
        programs[build] = p
    case = finish("commit_retune_inside", [plan], marks, programs, rng, gap,
                  samples=probe.samples)
    statuses = [f.status for f in case.lines[0].frames]
    if statuses != [seq.RETUNE, seq.DONE, seq.RETUNE, seq.DONE]:
        raise ScenarioError("frame statuses %s" % statuses)
    case.truth.append("# commit before sample %d, frame %d ends at stamp %d, injection sample %d"
                      % (inside, frame.number, line.ends[frame.number], injection))
    return case


# INJECTION SAMPLE

RATE_SHAPES = {9600: dict(slots=2, slot_len=64, rows=8, cols=5),
               4800: dict(slots=2, slot_len=64, rows=8, cols=5),
               2400: dict(slots=2, slot_len=48, rows=4, cols=5)}


def item_spacing(cfg):
    """Input samples between the channelizer's items."""
    return 8 * decimation(cfg.rate)


def off_grid(sample, cfg):
    """The first sample at or after `sample` half an item off the output grid of the frames
    before, which a restart keeps only at a whole number of items."""
    step = item_spacing(cfg)
    return sample + (step // 2 - sample) % step


def injected_at(case, marks, sample):
    """Packets of carrier 0 with the model's last marker moved to `sample`."""
    events = next(iter(case.programs.values())).events[0]
    taps = coefficient_banks()
    banks = {e.cfg.bank: taps[e.cfg.rate] for e in events if e.cfg.enable}
    markers = case.lines[0].injections
    moved = markers[:-1] + [(sample,) + tuple(markers[-1][1:])]
    items = timeline.channel_items(case.samples, moved, banks)
    frames = timeline.collect(items, marks, events)[0]
    results = [receiver.receive(f.bank, f.cfg, f.number) for f in frames if f.bank is not None]
    return out.packets(0, [item for result in results for item in result.items])


def inject_case(name, rng, builds, rate, where):
    """A retune of carrier 0 from traffic frame 0's set to another frequency and bank. Traffic
    frame 1 is dropped as RETUNE and the bursts of frame 2 show the output grid of the restarted
    channelizer in their info word 1. The commit is accepted

    * inside: in the middle of frame 0,
    * back: the same with frame 1 following frame 0 back to back, so that it starts between
      the apply and the injection sample,
    * last: in the last sample interval before frame 0's last stored sample,
    * after: at the first sample half an item off the grid that is MARGIN input samples or more
      after frame 0's end,
    * idle: half an item off the grid in the middle of the gap after frame 0,
    * flush: in the middle of frame 0, and a FLUSH takes it over while frame 0 is still
      collected, half an item off the grid.

    The case fails at generation unless frame 2's packets differ between the injection sample
    that the specification gives and one on the other side of the rule."""
    gap = 2048
    fmt = fmt_of(rate, replicas=2, **RATE_SHAPES[rate])
    cfg = carrier_cfg(fmt, 20000.0, 0)
    moved = replace(cfg, freq=tx.word_from_frequency(-45000.0) & 0xFFFFFFFF, bank=1)
    frames = [(cfg, bursts_in(fmt, rng, [(0, 1)]))]
    frames += [(moved, bursts_in(fmt, rng, [(0, 1)])) for _ in range(2)]
    plan = Plan(0, frames, required={1: []})
    if where == "flush":
        plan.required[0] = []
    marks = layout([plan], gap)
    if where == "back":
        marks[2] = marks[1] + input_frame(cfg)
    noise_rate = shadow.RATE_CODE[rate]

    # frame 0 as the first set alone collects it
    before = Program(builds[0])
    start_program(before, banks_for([cfg, moved]))
    before.set_carrier(0, 0, cfg)
    probe = Case(name, synthesize(air_of([plan]), marks, case_length([plan], marks), rng,
                                  noise_for(noise_rate)), marks, {builds[0]: before})
    model(probe, {builds[0]: before}, marks)
    line = probe.lines[0]
    frame = frame_at(line, marks, 0, cfg)
    if frame is None or frame.bank is None:
        raise ScenarioError("traffic frame 0 was not collected")
    first, end = frame.first_stamp, line.ends[frame.number]
    middle = ALIGN * ((first + end) // 2 // ALIGN)
    step = item_spacing(cfg)
    at = {"inside": middle, "back": middle, "last": end,
          "after": off_grid(end + timeline.MARGIN, cfg),
          "idle": off_grid((end + marks[2] + cfg.offset) // 2, cfg),
          "flush": middle}[where]
    flush_at = off_grid((middle + end) // 2, cfg) if where == "flush" else None
    if where in ("inside", "back", "last"):
        injection = end + timeline.INJECTION_DELAY
    else:
        injection = flush_at if where == "flush" else at

    # the other branch: on the grid for the first-sample rule, and for the e + 128 rule a
    # restart two samples after the frame's end
    other = end + 2 if where in ("inside", "back", "last") else injection - step // 2

    programs = {}
    for build in builds:
        p = Program(build)
        start_program(p, banks_for([cfg, moved]))
        p.set_carrier(0, 0, cfg)
        pending = admit.state_word(p.control, 0, collecting=True) & ~3 | admit.PENDING
        p.shadow(middle - ALIGN, 0, moved)
        p.command(at, 0)
        if where != "after" and where != "idle":
            p.read(at, carrier_reg(0, STATE), pending, 0)
        if where == "flush":
            p.command(flush_at, 0, commit=False, flush=True)
        programs[build] = p
    case = finish(name, [plan], marks, programs, rng, gap, noise_rate=noise_rate,
                  samples=probe.samples)
    statuses = [f.status for f in case.lines[0].frames]
    wanted = [seq.RETUNE, seq.CUT if where == "flush" else seq.DONE, seq.RETUNE, seq.DONE]
    if statuses != wanted:
        raise ScenarioError("frame statuses %s" % statuses)
    if case.lines[0].injections[-1][0] != injection:
        raise ScenarioError("the model injects at %d, not at %d"
                            % (case.lines[0].injections[-1][0], injection))

    # the case must tell the two branches apart
    alternative = injected_at(case, marks, other)
    expected = case.lines[0].packets()
    if alternative == expected:
        raise ScenarioError("an injection at %d gives the same packets" % other)
    words = ["%08x against %08x" % (b[2][0], a[2][0])
             for a, b in zip(alternative, expected) if a != b]
    case.truth.append("# commit before sample %d%s, frame %d from stamp %d to %d, injection "
                      "sample %d; info word 1 %s at an injection at %d"
                      % (at, "" if flush_at is None else ", flush before sample %d" % flush_at,
                         frame.number, first, end, injection, ", ".join(words), other))
    return case


# FLUSH

def flush_case(name, rng, builds, where, probe=None):
    """A FLUSH of carrier 0 with the same set: in collection (CUT) or after a hand-over, when
    the frame in SIC ends after its current step (every step is an alternative)."""
    gap = 4096
    plan, fmt, cfg = one_carrier_plan(rng, count=3, i_max=3)
    plan.frames[1] = (cfg, bursts_in(fmt, rng, [(0, 2), (1, 3)]))
    marks = layout([plan], gap)
    end_1 = marks[2] + cfg.offset + input_frame(cfg)
    plan.required[1] = []
    if where == "collect":
        at = ALIGN * ((marks[2] + cfg.offset + input_frame(cfg) * 9 // 10) // ALIGN)
        window = 0
    else:
        at = end_1 + timeline.MARGIN + 8
        window = 4 * ALIGN
    programs = {}
    for build in builds:
        p = Program(build)
        standard_host(p, [plan], marks, gap)
        if probe:
            # armed before the hand-over; the flush follows the signal while samples go on,
            # at least 40 samples after the hand-over
            armed = end_1 - 256
            p.line(armed, "P", probe, 1, 400000)
            p.shadow(armed, 0, cfg)
            p.command(armed, 0, commit=False, flush=True, sic_window=window, event_sample=at)
        else:
            p.shadow(at, 0, cfg)
            p.command(at, 0, commit=False, flush=True, sic_window=window)
        programs[build] = p
    case = finish(name, [plan], marks, programs, rng, gap, groups="tied", closing=False)
    line = case.lines[0]
    if where == "collect":
        statuses = [f.status for f in line.frames]
        if statuses != [seq.RETUNE, seq.DONE, seq.CUT, seq.DONE]:
            raise ScenarioError("frame statuses %s" % statuses)
        for build, p in programs.items():
            closing_reads(p, case, len(case.samples))
        return case
    if len(line.uncertain) != 1:
        raise ScenarioError("the flush met no frame in SIC")
    options = line.uncertain[0].options
    # a flush during a step always ends the frame FLUSHED, so the probe cases drop the
    # alternative in which the frame left SIC unflushed
    quiet = ALIGN * ((marks[3] + cfg.offset - 256) // ALIGN)
    for build, p in programs.items():
        values = []
        for a, option in enumerate(options):
            fake = timeline.Timeline(0, [f for f in line.frames if f.first_stamp < quiet],
                                     line.ends, dict(line.results))
            fake.uncertain = [timeline.Uncertain(line.uncertain[0].number, options)]
            value = timeline.last_frame(fake, [a])[0]
            values.append(0xFFFFFFFF if probe and a == len(options) - 1 else value)
        p.read(quiet, carrier_reg(0, LAST_FRAME), values)
        closing_reads(p, case, len(case.samples), [[a] for a in range(len(options))])
    return case


# CYCLE AND SAMPLE EDGES

READY_CYCLE = 7         # PREADY of a COMMAND that admission checks, counted from its setup cycle
EDGE_SPACING = 64       # cycles a sample; every item and marker slot of the carrier falls more
                        # than 20 cycles away from the edge under test


def timed_command(program, sample, carrier, presented, flush=False):
    """A COMMAND that presents input sample `sample` itself, `presented` cycles after its PREADY
    cycle, after the idle cycles that keep EDGE_SPACING. Returns the sample of the host event,
    the first one accepted from the cycle in which the command can first apply (the cycle after
    PREADY for a commit, one later for a flush, whose pulse blocks that cycle)."""
    word = carrier | (FLUSH if flush else COMMIT)
    reason = program.control.command(carrier, not flush, flush)
    if reason is not None:
        raise ScenarioError("the command before sample %d was refused: %s" % (sample, reason))
    cycle = READY_CYCLE + presented
    program.line(sample, "C", EDGE_SPACING - 1 - cycle)
    program.line(sample, "X", COMMAND, word, 0, cycle, READY_CYCLE)
    cfg = program.control.car[carrier].shadow
    program.control.apply(carrier)
    program.control.drained(carrier)
    event = sample if presented >= (1 if flush else 0) else sample + 1
    program.events[carrier].append(timeline.HostEvent(event, cfg, flush))
    return event


def retune_plan(rng, rate, sets, first_bursts=True):
    """Traffic frame 0 under sets[0], frames 1 (RETUNE) and 2 under sets[1]."""
    fmt = fmt_of(rate, replicas=2, **RATE_SHAPES[rate])
    frames = [(sets[0], bursts_in(fmt, rng, [(0, 1)]) if first_bursts else [])]
    frames += [(sets[1], bursts_in(fmt, rng, [(0, 1)])) for _ in range(2)]
    return Plan(0, frames, required={1: []})


def first_frame(name, plan, marks, builds, rng, sets, noise_rate):
    """Samples, and traffic frame 0 with its last stamp as the first set alone collects it."""
    before = Program(builds[0])
    start_program(before, banks_for(sets))
    before.set_carrier(0, 0, sets[0])
    probe = Case(name, synthesize(air_of([plan]), marks, case_length([plan], marks), rng,
                                  noise_for(noise_rate)), marks, {builds[0]: before})
    model(probe, {builds[0]: before}, marks)
    line = probe.lines[0]
    frame = frame_at(line, marks, 0, sets[0])
    if frame is None or frame.bank is None:
        raise ScenarioError("traffic frame 0 was not collected")
    return probe.samples, frame, line.ends[frame.number]


def packets_with(case, marks, markers=None, carrier=0):
    """A carrier's packets with the channelizer markers and marks given, the host events kept."""
    events = next(iter(case.programs.values())).events[carrier]
    taps = coefficient_banks()
    banks = {e.cfg.bank: taps[e.cfg.rate] for e in events if e.cfg.enable}
    markers = case.lines[carrier].injections if markers is None else markers
    items = timeline.channel_items(case.samples, markers, banks)
    frames = timeline.collect(items, marks, events, carrier)[0]
    results = [receiver.receive(f.bank, f.cfg, f.number) for f in frames if f.bank is not None]
    return out.packets(carrier, [item for result in results for item in result.items])


def differs(case, name, packets):
    """Fails the case when `packets` equal the model's, so that it could not see the change."""
    expected = case.lines[0].packets()
    if packets == expected:
        raise ScenarioError("%s gives the same packets" % name)
    words = ["%08x against %08x" % (b[2][0], a[2][0]) for a, b in zip(packets, expected) if a != b]
    case.truth.append("# %s: info word 1 %s"
                      % (name, ", ".join(words) or "the same, other words differ"))


def edge_spacing(case):
    for build, spacing in case.spacing.items():
        if spacing > EDGE_SPACING:
            raise ScenarioError("%s needs %d cycles a sample" % (build, spacing))
        case.spacing[build] = EDGE_SPACING


def inject_edge(name, rng, builds, presented):
    """A retune of carrier 0 committed 128 input samples after traffic frame 0's last stored
    sample e, with no frame in collection, so that it injects at the first sample accepted from
    its apply cycle on. Sample e + 128 is accepted `presented` cycles after the apply cycle
    (-1, 0 or 1), so the injection sample is e + 129, e + 128 or e + 128."""
    gap = 2048
    fmt = fmt_of(9600, replicas=2, **RATE_SHAPES[9600])
    cfg = carrier_cfg(fmt, 20000.0, 0)
    moved = replace(cfg, freq=tx.word_from_frequency(-45000.0) & 0xFFFFFFFF, bank=1)
    plan = retune_plan(rng, 9600, [cfg, moved])
    marks = layout([plan], gap)
    samples, frame, end = first_frame(name, plan, marks, builds, rng, [cfg, moved], 2)
    at = end + timeline.INJECTION_DELAY
    programs = {}
    for build in builds:
        p = Program(build)
        start_program(p, banks_for([cfg, moved]))
        p.set_carrier(0, 0, cfg)
        p.shadow(at - ALIGN, 0, moved)
        injection = timed_command(p, at, 0, presented)
        programs[build] = p
    case = finish(name, [plan], marks, programs, rng, gap, samples=samples)
    edge_spacing(case)
    statuses = [f.status for f in case.lines[0].frames]
    if statuses != [seq.RETUNE, seq.DONE, seq.RETUNE, seq.DONE]:
        raise ScenarioError("frame statuses %s" % statuses)
    markers = case.lines[0].injections
    if markers[-1][0] != injection:
        raise ScenarioError("the model injects at %d, not at %d" % (markers[-1][0], injection))
    other = at + 1 if injection == at else at
    differs(case, "an injection at %d" % other,
            packets_with(case, marks, markers[:-1] + [(other,) + tuple(markers[-1][1:])]))
    case.truth.append("# frame %d ends at stamp %d; sample %d accepted %d cycles after the apply "
                      "cycle; injection sample %d" % (frame.number, end, at, presented, injection))
    return case


def inject_wait_edge(name, rng, builds):
    """A retune of carrier 0 committed in the middle of traffic frame 0, which it waits for.
    The injection sample is e + 128 for the frame's last stored sample e, and the case fails at
    generation unless e + 127 and e + 129 each give other packets."""
    gap = 2048
    fmt = fmt_of(9600, replicas=2, **RATE_SHAPES[9600])
    cfg = carrier_cfg(fmt, 20000.0, 0)
    moved = replace(cfg, freq=tx.word_from_frequency(-45000.0) & 0xFFFFFFFF, bank=1)
    plan = retune_plan(rng, 9600, [cfg, moved])
    marks = layout([plan], gap)
    samples, frame, end = first_frame(name, plan, marks, builds, rng, [cfg, moved], 2)
    middle = ALIGN * ((frame.first_stamp + end) // 2 // ALIGN)
    programs = {}
    for build in builds:
        p = Program(build)
        start_program(p, banks_for([cfg, moved]))
        p.set_carrier(0, 0, cfg)
        pending = admit.state_word(p.control, 0, collecting=True) & ~3 | admit.PENDING
        p.shadow(middle - ALIGN, 0, moved)
        p.command(middle, 0)
        p.read(middle, carrier_reg(0, STATE), pending, 0)
        programs[build] = p
    case = finish(name, [plan], marks, programs, rng, gap, samples=samples)
    statuses = [f.status for f in case.lines[0].frames]
    if statuses != [seq.RETUNE, seq.DONE, seq.RETUNE, seq.DONE]:
        raise ScenarioError("frame statuses %s" % statuses)
    markers = case.lines[0].injections
    injection = end + timeline.INJECTION_DELAY
    if markers[-1][0] != injection:
        raise ScenarioError("the model injects at %d, not at %d" % (markers[-1][0], injection))
    for other in (injection - 1, injection + 1):
        differs(case, "an injection at %d" % other,
                packets_with(case, marks, markers[:-1] + [(other,) + tuple(markers[-1][1:])]))
    case.truth.append("# commit before sample %d, frame %d ends at stamp %d, injection sample %d"
                      % (middle, frame.number, end, injection))
    return case


def flush_due(name, rng, builds, presented):
    """A retune of carrier 0 committed in the middle of traffic frame 0 (no bursts) injects at
    I = e + 128, and a FLUSH with another frequency and bank meets its marker. Sample I is
    accepted `presented` cycles after the first cycle in which the flush could apply (1, 0 or
    -1), so the flush waits for the marker in each case and injects at I + 1."""
    gap = 2048
    fmt = fmt_of(9600, replicas=2, **RATE_SHAPES[9600])
    cfg = carrier_cfg(fmt, 20000.0, 0)
    moved = replace(cfg, freq=tx.word_from_frequency(-45000.0) & 0xFFFFFFFF, bank=1)
    flushed = replace(cfg, freq=tx.word_from_frequency(45000.0) & 0xFFFFFFFF, bank=0)
    plan = retune_plan(rng, 9600, [cfg, flushed], first_bursts=False)
    marks = layout([plan], gap)
    samples, frame, end = first_frame(name, plan, marks, builds, rng, [cfg, moved, flushed], 2)
    middle = ALIGN * ((frame.first_stamp + end) // 2 // ALIGN)
    due = end + timeline.INJECTION_DELAY
    programs = {}
    for build in builds:
        p = Program(build)
        start_program(p, banks_for([cfg, moved, flushed]))
        p.set_carrier(0, 0, cfg)
        p.shadow(middle - ALIGN, 0, moved)
        p.command(middle, 0)
        p.shadow(due - ALIGN, 0, flushed)
        timed_command(p, due, 0, presented + 1, flush=True)
        programs[build] = p
    case = finish(name, [plan], marks, programs, rng, gap, samples=samples)
    edge_spacing(case)
    statuses = [f.status for f in case.lines[0].frames]
    if statuses != [seq.RETUNE, seq.DONE, seq.RETUNE, seq.DONE]:
        raise ScenarioError("frame statuses %s" % statuses)
    markers = case.lines[0].injections
    if [m[0] for m in markers[-2:]] != [due, due + 1]:
        raise ScenarioError("the model injects at %s, not at %d and %d"
                            % ([m[0] for m in markers], due, due + 1))
    differs(case, "the flush injected at %d" % (due + 2),
            packets_with(case, marks, markers[:-1] + [(due + 2,) + tuple(markers[-1][1:])]))
    differs(case, "the flush's marker alone at %d" % due,
            packets_with(case, marks, markers[:-2] + [(due,) + tuple(markers[-1][1:])]))
    case.truth.append("# commit before sample %d, frame %d ends at stamp %d, its marker at %d; "
                      "sample %d accepted %d cycles after the flush could first apply"
                      % (middle, frame.number, end, due, due, presented))
    return case


def frame_edge(name, rng, builds):
    """Traffic frames of carrier 0 at OFFSET 0 whose mark + OFFSET falls exactly on an item's
    stamp, one input sample before it and one after it. The first two start at that item and
    the third at the next one, and the case fails at generation unless a start moved by one
    input sample either way gives other packets."""
    gap = 2048
    fmt = fmt_of(9600, replicas=2, **RATE_SHAPES[9600])
    cfg = carrier_cfg(fmt, 20000.0, 0, offset=0)
    plan = Plan(0, [(cfg, [traffic.make_burst(fmt, rng, (0, 1), delta=0.0)]) for _ in range(3)])
    marks = layout([plan], gap)
    taps = coefficient_banks()
    grid = timeline.channel_items(np.zeros((case_length([plan], marks), 2), dtype=np.int64),
                                  [(0, timeline.chan_fields(cfg), 0)], {cfg.bank: taps[cfg.rate]})
    stamps = grid[:, 0]
    wanted = []
    for j, shift in enumerate((0, -1, 1)):
        item = int(stamps[np.searchsorted(stamps, marks[j + 1] + cfg.offset)])
        marks[j + 1] = item - cfg.offset + shift
        wanted.append(item + (item_spacing(cfg) if shift > 0 else 0))
    programs = {}
    for build in builds:
        p = Program(build)
        standard_host(p, [plan], marks, gap)
        programs[build] = p
    case = finish(name, [plan], marks, programs, rng, gap)
    frames = case.lines[0].frames
    if [f.status for f in frames] != [seq.RETUNE, seq.DONE, seq.DONE, seq.DONE]:
        raise ScenarioError("frame statuses %s" % [f.status for f in frames])
    if [f.first_stamp for f in frames[1:]] != wanted:
        raise ScenarioError("frames start at %s, not at %s"
                            % ([f.first_stamp for f in frames[1:]], wanted))
    for shift in (-1, 1):
        differs(case, "starts moved by %d" % shift,
                packets_with(case, [m + shift for m in marks]))
    case.truth.append("# marks %s, traffic frames from stamps %s" % (marks, wanted))
    return case


OFFSET_MAX = (1 << 24) - 1     # SH_OFFSET is 24 bits


def frame_edge_max(name, rng, builds):
    """OFFSET 2^24 - 1 on carriers 0 to 2, whose channelizers restart one input sample apart,
    so that one mark puts mark + OFFSET exactly on an item of carrier 0, one input sample before
    an item of carrier 1 and one after an item of carrier 2. A frame of that length takes one
    mark period per edge, so the three edges share one frame on three carriers, and the case
    runs on the large build alone."""
    if "large" not in builds:
        raise ScenarioError("the case needs three carriers")
    fmt = fmt_of(9600, replicas=2, **RATE_SHAPES[9600])
    order = (2, 0, 1)                    # carrier 2 restarts first, carrier 1 last
    first, mark = 2048, 4096
    plans, starts = [], {}
    for carrier in range(3):
        near = carrier_cfg(fmt, ISOLATION_FREQS[carrier], 0, i_max=1)
        far = replace(near, offset=OFFSET_MAX)
        bursts = [traffic.make_burst(fmt, rng, (0, 1), delta=0.0)]
        plans.append(Plan(carrier, [(far, bursts)]))
        starts[carrier] = near
    taps = coefficient_banks()
    restart = {c: 64 + order.index(c) for c in range(3)}
    near = starts[0]
    grid = timeline.channel_items(np.zeros((mark + OFFSET_MAX + 64, 2), dtype=np.int64),
                                  [(restart[0], timeline.chan_fields(near), 0)],
                                  {near.bank: taps[near.rate]})[:, 0]
    item = int(grid[np.searchsorted(grid, mark + OFFSET_MAX)])
    marks = [first, item - OFFSET_MAX]
    step = item_spacing(near)
    wanted = {0: item, 1: item + 1, 2: item - 1 + step}

    p = Program("large")
    start_program(p, {0: near.rate})
    for carrier in range(3):
        p.shadow(0, carrier, starts[carrier])
    for carrier in order:
        p.command(restart[carrier], carrier)
    later = first + near.offset + ALIGN
    for plan in plans:
        p.set_carrier(later, plan.carrier, plan.frames[0][0])
    programs = {"large": p}
    case = finish(name, plans, marks, programs, rng, 2048)
    for carrier in range(3):
        frames = case.lines[carrier].frames
        if [f.status == seq.RETUNE for f in frames] != [True, False] or frames[1].bank is None:
            raise ScenarioError("carrier %d frame statuses %s" % (carrier, [f.status for f in frames]))
        if frames[1].first_stamp != wanted[carrier]:
            raise ScenarioError("carrier %d starts at %d, not at %d"
                                % (carrier, frames[1].first_stamp, wanted[carrier]))
    for shift in (-1, 1):
        moved = [m + shift for m in marks]
        same = all(packets_with(case, moved, carrier=c) == case.lines[c].packets() for c in range(3))
        if same:
            raise ScenarioError("starts moved by %d give the same packets" % shift)
    case.truth.append("# mark %d + OFFSET %d = %d; carriers 0 to 2 start at %s"
                      % (marks[1], OFFSET_MAX, marks[1] + OFFSET_MAX, wanted))
    return case


# ERROR CASES

def frame_short(rng, builds):
    """A mark one sample short of a frame cuts nothing, one a stored sample short gives SHORT."""
    gap = 2048
    plan, fmt, cfg = one_carrier_plan(rng, count=4)
    frame = input_frame(cfg)
    marks = layout([plan], gap)
    # traffic frame 1 follows frame 0 one input sample short of a frame, and frame 2 follows
    # frame 1 one stored sample and one input sample short, which cuts frame 1
    step = 8 * decimation(cfg.rate)
    marks[2] = marks[1] + frame - 1
    marks[3] = marks[2] + frame - step - 1
    marks[4] = marks[3] + ALIGN * math.ceil((frame + gap) / ALIGN)
    plan.required[1] = []
    programs = {}
    for build in builds:
        p = Program(build)
        standard_host(p, [plan], marks, gap)
        programs[build] = p
    case = finish("frame_short", [plan], marks, programs, rng, gap)
    statuses = [f.status for f in case.lines[0].frames]
    if seq.SHORT not in statuses:
        raise ScenarioError("no SHORT frame: %s" % statuses)
    case.truth.append("# frame statuses %s" % statuses)
    return case


def header_payload(fmt, rng, replicas, slot_lo, slot_hi, crc_error=False):
    header = air.Header(replicas, slot_lo, slot_hi)
    payload = air.build_payload(fmt, header, rng.integers(0, 2, fmt.user_bits, dtype=np.uint8))
    if crc_error:
        payload[fmt.payload_bits - 3] ^= 1
    return payload


def header_errors(rng, builds):
    """Bursts judged CRC or HEADER: a bad CRC, a replica count against the set, the own slot
    missing, a twin outside the frame and a twin equal to the own slot."""
    gap = 2048
    plan, fmt, cfg = one_carrier_plan(rng, count=3, i_max=2)
    bad = [
        [traffic.make_burst(fmt, rng, (1,), payload=header_payload(fmt, rng, 2, 1, 9)),
         traffic.make_burst(fmt, rng, (3,), payload=header_payload(fmt, rng, 2, 3, 3))],
        [traffic.make_burst(fmt, rng, (0,), payload=header_payload(fmt, rng, 1, 0, 0)),
         traffic.make_burst(fmt, rng, (2,), payload=header_payload(fmt, rng, 2, 1, 3))],
        [traffic.make_burst(fmt, rng, (1, 2), payload=header_payload(fmt, rng, 2, 1, 2, True)),
         traffic.make_burst(fmt, rng, (0, 3))],
    ]
    for j in range(3):
        plan.frames[j] = (cfg, bad[j])
        plan.required[j] = [1] if j == 2 else []
    marks = layout([plan], gap)
    programs = {}
    for build in builds:
        p = Program(build)
        standard_host(p, [plan], marks, gap)
        programs[build] = p
    case = finish("header_errors", [plan], marks, programs, rng, gap)
    judged = [j.outcome for r in case.lines[0].results.values() for j in r.judged]
    if judged.count(acc.HEADER) < 4 or judged.count(acc.CRC) < 1:
        raise ScenarioError("outcomes %s" % judged)
    case.truth.append("# outcomes %s" % judged)
    return case


def duplicate(rng, builds):
    """Two copies of one burst whose twin cancellation misses, so the second decode is a DUP."""
    gap = 2048
    for attempt in range(20):
        plan, fmt, cfg = one_carrier_plan(rng, count=1, i_max=3)
        payload = air.random_payload(fmt, rng, (1, 3))
        first = traffic.make_burst(fmt, rng, (1,), payload=payload, delta=-2.0, offset=0.06)
        second = traffic.make_burst(fmt, rng, (3,), payload=payload, delta=2.5, offset=-0.07)
        plan.frames[0] = (cfg, [first, second])
        plan.required[0] = [0]
        marks = layout([plan], gap)
        programs = {}
        for build in builds:
            p = Program(build)
            standard_host(p, [plan], marks, gap)
            programs[build] = p
        case = finish("duplicate", [plan], marks, programs, rng, gap)
        if any(r.duplicates for r in case.lines[0].results.values()):
            case.truth.append("# draw %d" % attempt)
            return case
    raise ScenarioError("no draw gave a duplicate")


def sink_stall(rng, builds):
    """A sink stalled for two frames with a one-page quota: whole packets are dropped with the
    flag on the next status word, and the cancellations and every other count are unchanged."""
    gap = 2048
    plan, fmt, cfg = one_carrier_plan(rng, count=3, quota=1)
    for j in range(3):
        plan.frames[j] = (cfg, bursts_in(fmt, rng, [(0, 2), (1, 3)]))
    marks = layout([plan], gap)
    programs = {}
    for build in builds:
        p = Program(build)
        standard_host(p, [plan], marks, gap)
        programs[build] = p
    case = finish("sink_stall", [plan], marks, programs, rng, gap, sink_drops={0})
    stall_until = marks[3] + cfg.offset + input_frame(cfg) // 2
    case.stalls = [(marks[1], 1000, stall_until)]
    case.options.append("+sink_drops=1")
    packets = len(case.lines[0].packets())
    if packets < 4:
        raise ScenarioError("only %d packets" % packets)
    return case


def saturation(rng, builds):
    """Stored samples saturate at a storage shift of 0, and the bursts still decode."""
    gap = 2048
    plan, fmt, cfg = one_carrier_plan(rng, count=2, shift=0)
    plan.level_dbfs = -12.0
    marks = layout([plan], gap)
    programs = {}
    for build in builds:
        p = Program(build)
        standard_host(p, [plan], marks, gap)
        programs[build] = p
    case = finish("saturation", [plan], marks, programs, rng, gap, noise_rate=2)
    counts = timeline.counters(case.lines[0])
    if counts["SATURATIONS"] == 0:
        raise ScenarioError("nothing saturated")
    subtraction = sum(r.sub_saturations for r in case.lines[0].results.values())
    case.truth.append("# %d saturations, %d of them in subtractions" % (counts["SATURATIONS"],
                                                                          subtraction))
    return case


def sub_saturation(rng, builds):
    """Two bursts near full scale share a slot at a storage shift of 0, one of them with a clean
    twin. Cancelling that twin in the shared slot leaves the other burst above 12 bits where the
    two were in antiphase, so the read-modify-write saturates, and the other burst is then
    detected and decoded on the saturated residual."""
    gap = 2048
    for attempt in range(10):
        plan, fmt, cfg = one_carrier_plan(rng, count=2, shift=0, i_max=3)
        for j in range(2):
            plan.frames[j] = (cfg, [traffic.make_burst(fmt, rng, (0, 2)),
                                    traffic.make_burst(fmt, rng, (2, 3))])
        plan.level_dbfs = -12.0
        marks = layout([plan], gap)
        programs = {}
        for build in builds:
            p = Program(build)
            standard_host(p, [plan], marks, gap)
            programs[build] = p
        try:
            case = finish("sub_saturation", [plan], marks, programs, rng, gap)
        except ScenarioError:
            continue
        results = case.lines[0].results.values()
        if all(r.sub_saturations for r in results if r.judged):
            break
    else:
        raise ScenarioError("no draw saturated a subtraction in every frame")
    counts = timeline.counters(case.lines[0])
    case.truth.append("# draw %d: %d saturations, of them in subtractions %s" % (
        attempt, counts["SATURATIONS"], [r.sub_saturations for r in results]))
    return case


# ISOLATION

ISOLATION_FREQS = (-150000.0, -50000.0, 50000.0, 150000.0)


def isolation(rng, builds, touch, stall=False):
    """Carrier 0 carries the same traffic in both runs; in the touch run the other carriers
    get random commits, retunes, flushes, disables and coefficient writes. With stall, the
    sink takes nothing from the first traffic frame to the last sample and every quota is one
    page, so each carrier keeps its first packets and loses the rest."""
    if "large" not in builds:
        raise ScenarioError("isolation needs the large build")
    gap = 2048
    # both runs of a pair take the traffic and noise of one draw
    family = "isolation_stall" if stall else "isolation"
    rng = np.random.default_rng([SEED, zlib.crc32(family.encode())])
    draw = np.random.default_rng(int(rng.integers(1 << 30)))
    plans = []
    for carrier in range(4):
        plan, fmt, cfg = one_carrier_plan(draw, count=2, freq=ISOLATION_FREQS[carrier])
        cfg = replace(cfg, bank=0, quota=1 if stall else 8)
        plan.frames = [(cfg, bursts) for _, bursts in plan.frames]
        if stall and carrier == 0:
            # four packets against a page that holds two
            plan.frames = [(cfg, bursts_in(fmt, draw, [(0, 2), (1, 3)])) for _ in plan.frames]
        plan.carrier = carrier
        plans.append(plan)
    marks = layout(plans, gap)
    p = Program("large")
    standard_host(p, plans, marks, gap)
    length = case_length(plans, marks)
    if touch:
        activity = np.random.default_rng([SEED, zlib.crc32(b"touch")])
        others = [replace(plans[c].frames[0][0], det_thr=int(activity.integers(150, 230)),
                          i_max=int(activity.integers(1, 4))) for c in range(1, 4)]
        for k in range(ALIGN * 40, length - 1024, ALIGN * 37):
            carrier = int(activity.integers(1, 4))
            action = activity.integers(0, 6)
            cfg = others[carrier - 1]
            if action == 0:
                cfg = replace(cfg, det_thr=int(activity.integers(150, 230)))
            elif action == 1:
                cfg = replace(cfg, freq=int(activity.integers(0, 1 << 32)))
            elif action == 2:
                cfg = replace(cfg, enable=int(activity.integers(0, 2)))
            elif action == 3:
                cfg = replace(cfg, bank=int(activity.integers(1, 4)), rate=int(activity.integers(0, 3)))
            elif action == 4:
                bank = int(activity.integers(1, 4))
                for tap in activity.integers(0, 256, 4):
                    p.write(int(k), tap_addr(bank, int(tap)), int(activity.integers(0, 1 << 18)), -1)
                continue
            others[carrier - 1] = cfg
            for index, word in enumerate(cfg.shadow_words()):
                p.write(int(k), carrier_reg(carrier, 4 * index), word, -1)
            command = carrier | (FLUSH if action == 5 else COMMIT)
            p.write(int(k), COMMAND, command, -1)
    programs = {"large": p}
    name = "isolation_%s%s" % ("stall_" if stall else "", "touch" if touch else "base")
    case = finish(name, plans, marks, programs, rng, gap, closing=False)
    case.options.append("+check=0")
    if stall:
        case.stalls = [(marks[1], 1000, len(case.samples) - 1)]
        case.options.append("+sink_drops=1")
    case.extra_files["watched.txt"] = "# carriers compared between the base and touch runs\n0\n"
    base = CAR_BASE
    counts = timeline.counters(case.lines[0])
    for name, offset in COUNTERS:
        if stall and name == "BURSTS":
            p.line(len(case.samples), "B", base + offset, 0)
        elif stall and name == "SINK_DROPS":
            p.line(len(case.samples), "D", base + offset, counts["BURSTS"], 0)
        else:
            p.read(len(case.samples), base + offset, counts[name])
    # the other carriers' sets of the touch run may ask for a wider spacing
    for c in range(1, 4):
        case.lines.pop(c)
    case.spacing["large"] = max(case.spacing["large"], 100)
    return case


# RESETS

def reset_short(rng, builds):
    """reset_traffic with a reset of one cycle, the shortest legal one."""
    return reset_traffic(rng, builds, "reset_short", 1)


def reset_traffic(rng, builds, name="reset_traffic", cycles=5):
    """A reset while frame 1 is collected, with an access and a marked sample in the first
    cycle after it; the block is set up again and resolves the frames that follow."""
    gap = 2048
    plan, fmt, cfg = one_carrier_plan(rng, count=4)
    marks = layout([plan], gap)
    cut = ALIGN * ((marks[2] + cfg.offset + input_frame(cfg) // 2) // ALIGN)
    after = [m - cut for m in marks if m > cut]
    # after the reset the enabling commit needs its own RETUNE frame, so the second mark after
    # the cut is the first traffic frame of the second epoch
    length = case_length([plan], marks)
    samples = synthesize(air_of([plan]), marks, length, rng, noise_for(2))
    samples_after = samples[cut:]
    programs = {}
    for build in builds:
        p = Program(build)
        standard_host(p, [plan], marks, gap)
        p.read(cut, 0x0000, RA_ID)
        p.read(cut, SAMPLE_COUNT, 1)
        p.read(cut, carrier_reg(0, STATE), 0)
        p.read(cut, IRQ_STATUS, 0)
        for name, offset in COUNTERS:
            p.read(cut, carrier_reg(0, offset), 0)
        programs[build] = p
    first = Case(name, samples, marks, programs)
    model(first, programs, marks)
    before = first.lines[0]
    packets_before = [pk for f in before.frames if f.bank is not None and f.first_stamp < cut
                      for pk in out.packets(0, before.results[f.number].items)]

    # the second epoch, with stamps from the sample after the reset
    second_programs = {}
    for build in builds:
        p = Program(build)
        start_program(p, banks_for([cfg]), 1)
        p.set_carrier(1, 0, cfg)
        second_programs[build] = p
    marks_after = [0] + after
    case = Case(name, samples_after, marks_after, second_programs)
    model(case, second_programs, marks_after)
    line = case.lines[0]
    frames = [f.status for f in line.frames]
    if seq.DONE not in frames:
        raise ScenarioError("no frame resolved after the reset: %s" % frames)
    start = marks[4] - cut + cfg.offset
    frame = next((f for f in line.frames if start <= f.first_stamp < start + ALIGN), None)
    sent = plan.frames[3][1]
    if frame is None or frame.bank is None:
        raise ScenarioError("traffic frame 3 was not collected after the reset")
    got = [x.bits for x in line.results[frame.number].accepted]
    if len(got) != len(sent) or not all(any(np.array_equal(b.payload, g) for g in got) for b in sent):
        raise ScenarioError("traffic frame 3 was not resolved after the reset")
    for build in builds:
        p = programs[build]
        q = second_programs[build]
        q.lines = [(k + cut, *rest) for k, *rest in q.lines]
        p.lines += q.lines
        p.control = q.control
        p.events = q.events
        case.spacing[build] = min_spacing({0: [cfg]}, build)
    case.samples = samples
    case.lines = {0: line}
    for build, p in programs.items():
        closing_reads(p, case, len(samples))
    case.programs = programs
    case.resets = [(cut, cycles)]
    case.epochs = {(0, 0): packets_before}
    case.marks = marks
    case.drain = DRAIN_MARGIN + 8 * admit.step_cycles(cfg.slot_len, cfg.block_length)
    case.truth = ["# reset before sample %d; %d packets may come before it" % (cut, len(packets_before))]
    case.truth += ["frame %d at stamp %d after the reset: status %d" % (f.number, f.first_stamp, f.status)
                   for f in line.frames]
    return case


# TIME SHARING AND THE W4 TRANSITION

def time_sharing(rng, builds):
    """Four carriers at 9,600 sym/s at the minimum spacing of the worst admitted set: N_S = 2,
    L_S = 128, R·C = 112, the largest admitted I_MAX, and in every frame two bursts 15 dB apart
    in both slots, so that visits find two candidates and every cancellation dirties both slots.
    Every frame must leave SIC within its bound, measured from its hand-over."""
    gap = 1024
    plans = []
    for carrier in range(4):
        fmt = fmt_of(9600, slots=2, slot_len=128, guard=0, rows=14, cols=8, replicas=2)
        cfg = carrier_cfg(fmt, ISOLATION_FREQS[carrier], 0, i_max=8, quota=8)
        cfg = replace(cfg, i_max=admit.largest_i_max(cfg, 4))
        frames = []
        for j in range(2):
            bursts = [traffic.make_burst(fmt, rng, (0, 1), power_db=p) for p in (15.0, 0.0)]
            frames.append((cfg, bursts))
        plans.append(Plan(carrier, frames))
        plans[-1].required = {0: [], 1: []}
    marks = layout(plans, gap)
    p = Program("large")
    standard_host(p, plans, marks, gap)
    programs = {"large": p}
    case = finish("time_sharing", plans, marks, programs, rng, gap)
    cfg = plans[0].frames[0][0]
    with_bound = admit.bound(cfg, 4)
    case.options.append("+sic_bounds=sic_bounds.txt")
    case.extra_files = {"sic_bounds.txt": "".join("%d %d\n" % (c, with_bound) for c in range(4))}
    passes = [r.passes for line in case.lines.values() for r in line.results.values()]
    case.truth.append("# I_MAX %d, bound %d cycles, passes %s, spacing %d" % (
        cfg.i_max, with_bound, passes, case.spacing["large"]))
    return case


def w4_transition(rng, builds):
    """From a 7-slot frame of 128 symbols (bound 598,528 cycles, I_MAX 1) to the smallest
    frame, 2 slots of 48 symbols (period 614,400 cycles), at 100 cycles a sample: the last old
    frame may hold its bank while new frames fill, and no frame is dropped."""
    gap = 1024
    old_fmt = fmt_of(9600, slots=7, slot_len=128, guard=0, rows=14, cols=8, replicas=2)
    new_fmt = fmt_of(9600, slots=2, slot_len=48, guard=0, rows=3, cols=6, replicas=2)
    old = carrier_cfg(old_fmt, 20000.0, 0, i_max=1)
    new = carrier_cfg(new_fmt, 20000.0, 0, i_max=1)
    if admit.bound(old, 4) > admit.period(new):
        raise ScenarioError("the transition would be refused")
    frames = [(old, bursts_in(old_fmt, rng, [(0, 6), (1, 5), (2, 4)]))]
    frames += [(new, bursts_in(new_fmt, rng, [(0, 1)])) for _ in range(4)]
    plan = Plan(0, frames)
    marks = layout([plan], gap)
    # the new frames follow each other at the mark period of one frame plus a small gap
    programs = {}
    for build in ("large",):
        p = Program(build)
        standard_host(p, [plan], marks, gap)
        programs[build] = p
    case = finish("w4_transition", [plan], marks, programs, rng, gap)
    case.spacing = {"large": 100}
    statuses = [f.status for f in case.lines[0].frames]
    if statuses.count(seq.RETUNE) != 1 or len(statuses) != 6:
        raise ScenarioError("frame statuses %s" % statuses)
    return case


# WORST LOAD AND DROPPED FRAMES

def peeling_chain(fmt, rng, top, links):
    """Bursts that resolve one a pass down from slot `top`. Burst p sits in slots top - p and
    top - p - 1, and its lower copy collides at equal power and timing with burst p + 1, which
    therefore decodes only in the pass after burst p is cancelled. A burst with a wrong CRC
    blocks the lowest slot, because an undisturbed twin there would undo the chain from below
    in the first pass. Returns the bursts, the blocking one last."""
    bursts = [traffic.make_burst(fmt, rng, (top - p, top - p - 1), delta=0.0)
              for p in range(links)]
    bottom = top - links
    payload = header_payload(fmt, rng, 2, bottom, bottom, crc_error=True)
    bursts.append(traffic.make_burst(fmt, rng, (bottom,), delta=0.0, payload=payload))
    return bursts


def chain_frame(fmt, rng, i_max):
    """Chains stacked from the top slot down, the first as long as the passes allow. With
    G = 0 and L_sync + R·C = L_S every cancellation also dirties both neighbours of each copy.
    Returns the bursts and the indices of those that must be delivered."""
    bursts, required = [], []
    top = fmt.num_slots - 1
    while top >= 1:
        links = min(i_max, top)
        chain = peeling_chain(fmt, rng, top, links)
        required += range(len(bursts), len(bursts) + links)
        bursts += chain
        top -= links + 1
    return bursts, required


def visits_per_pass(result):
    counts = {}
    for number, _, _ in result.visits:
        counts[number] = counts.get(number, 0) + 1
    return [counts[p] for p in sorted(counts)]


def chain_plans(rng, slots, slot_len, rows, cols, count):
    fmt = fmt_of(9600, slots=slots, slot_len=slot_len, guard=0, rows=rows, cols=cols, replicas=2)
    plans = []
    for carrier in range(4):
        cfg = carrier_cfg(fmt, ISOLATION_FREQS[carrier], 0, i_max=8, quota=8)
        cfg = replace(cfg, i_max=admit.largest_i_max(cfg, 4))
        frames, required = [], {}
        for j in range(count):
            bursts, needed = chain_frame(fmt, rng, cfg.i_max)
            frames.append((cfg, bursts))
            required[j] = needed
        plans.append(Plan(carrier, frames, required=required))
    return plans


def chain_truth(case, cfg, spacing):
    rows = []
    for carrier, line in sorted(case.lines.items()):
        for frame in line.frames:
            result = line.results.get(frame.number)
            if result is not None:
                rows.append("# carrier %d frame %d: status %d, slots visited in passes 1 to %d: %s"
                            % (carrier, frame.number, result.status, result.passes,
                               " ".join(str(v) for v in visits_per_pass(result))))
    period = cfg.frame_symbols * (256 >> cfg.rate)
    rows.append("# N_S %d, L_S %d, R·C %d, I_MAX %d, bound %d cycles, frame period %d cycles at "
                "%d cycles a sample" % (cfg.num_slots, cfg.slot_len, cfg.block_length, cfg.i_max,
                                        admit.bound(cfg, 4), period * spacing, spacing))
    return rows


def worst_load(rng, builds, name, slots, slot_len, rows, cols, count):
    """Four carriers at 9,600 sym/s with the largest admitted I_MAX, frames back to back at the
    minimum spacing of the set. Each frame holds peeling chains, so every pass cancels bursts
    and keeps the slots around them dirty, and the longest chain reaches the last pass. Every
    frame must leave SIC within its bound, measured from its hand-over, and none is dropped."""
    if "large" not in builds:
        raise ScenarioError("the worst load needs the large build")
    gap = 1024
    failures = []
    for attempt in range(6):
        plans = chain_plans(rng, slots, slot_len, rows, cols, count)
        marks = layout(plans, gap)
        p = Program("large")
        standard_host(p, plans, marks, gap)
        try:
            case = finish(name, plans, marks, {"large": p}, rng, gap)
        except ScenarioError as error:
            failures.append(str(error))
            continue
        i_max = plans[0].frames[0][0].i_max
        short = [(c, f.number) for c, line in case.lines.items() for f in line.frames
                 if f.bank is not None and line.results[f.number].passes < i_max]
        if not short:
            break
        failures.append("frames %s end before the last pass" % short)
    else:
        raise ScenarioError("; ".join(failures))
    cfg = plans[0].frames[0][0]
    case.options.append("+sic_bounds=sic_bounds.txt")
    case.extra_files["sic_bounds.txt"] = "".join("%d %d\n" % (c, admit.bound(cfg, 4))
                                                  for c in range(4))
    # the last output comes in the last pass of the last frame, so a few steps cover the rest
    case.drain = DRAIN_MARGIN + 16 * admit.S_MAX
    case.truth += chain_truth(case, cfg, case.spacing["large"]) + ["# draw %d" % attempt]
    return case


def dropped_frames(rng, builds):
    """The worst load at the channelizer's minimum spacing, below the SIC minimum: frames may
    find both banks held and be DROPPED. Which ones depends on cycle timing, so each frame is
    delivered whole or not at all, the frames resolved plus the frames dropped must add up to
    the frames started, and the frames that leave SIC do so within their bound."""
    case = worst_load(rng, builds, "dropped_frames", 16, 128, 14, 8, 3)
    program = case.programs["large"]
    at = len(case.samples)
    cfg = None
    for carrier, line in sorted(case.lines.items()):
        cfg = line.frames[-1].cfg
        groups = {f.number: [0, len(out.packets(carrier, line.results[f.number].items))]
                  for f in line.frames if f.bank is not None}
        case.extra_files["expected_%d.txt" % carrier] = expected_text(line, None, False, groups)
        base = carrier_reg(carrier, 0)
        program.line(at, "S", "%d,%d" % (base + COUNTER["FRAMES"], base + COUNTER["FRAMES_DROPPED"]),
                     len(line.frames))
    program.lines = [line for line in program.lines if line[0] < at or line[1] == "S"]
    program.read(at, OVERRUN_COUNT, 0)
    spacing = chan_spacing([cfg.rate] * 4, "large")
    case.truth = [row for row in case.truth if "frame period" not in row]
    case.truth += chain_truth(case, cfg, spacing)[-1:]
    case.truth.append("# spacing %d against a minimum of %d" % (spacing, case.spacing["large"]))
    case.spacing["large"] = spacing
    return case


# SOAK

SOAK_FORMATS = [dict(slots=2, slot_len=64, rows=8, cols=5), dict(slots=4, slot_len=48, rows=4, cols=6),
                dict(slots=3, slot_len=64, rows=6, cols=6), dict(slots=4, slot_len=64, rows=5, cols=7)]


def soak(rng, builds, seed):
    """Random sets, loads and host actions on every carrier of each build, frame after frame:
    commits of SIC-only fields, retunes and flushes in collection, all against the model,
    which runs each carrier alone, so any effect of one carrier on another fails the case."""
    gap = 2048
    count = 4 if seed == 1 else 6
    plans = []
    actions = {}
    for carrier in range(4):
        rate = 2 if rng.random() < 0.8 or seed == 1 else 1
        frames = []
        cfg = None
        for j in range(count):
            choice = rng.integers(0, 4) if j else 0
            if cfg is None or choice == 1:
                while True:
                    shape = SOAK_FORMATS[int(rng.integers(len(SOAK_FORMATS)))]
                    replicas = int(rng.integers(1, 3))
                    fmt = fmt_of(shape_rate(rate), guard=int(rng.integers(2, 5)),
                                 replicas=replicas, **shape)
                    settings = dict(i_max=int(rng.integers(1, 4)),
                                    det_thr=int(rng.integers(190, 215)),
                                    seg=int(rng.integers(4, 8)), quota=8)
                    fresh = carrier_cfg(fmt, ISOLATION_FREQS[carrier], rate - 1 if rate else 0,
                                        **settings)
                    if cfg is None:
                        break
                    fresh = replace(fresh, freq=cfg.freq, bank=cfg.bank, rate=cfg.rate,
                                    offset=cfg.offset)
                    # a commit to a frame shorter than the active bound is refused (review W4)
                    if admit.bound(cfg, 4) <= admit.period(fresh):
                        break
                cfg = fresh
            elif choice == 2:
                cfg = replace(cfg, freq=(cfg.freq + int(rng.integers(-4000, 4000)) * 1000) & 0xFFFFFFFF)
            fmt = config.to_format(cfg)
            load = rng.uniform(0.2, 0.7)
            draw = traffic.draw_frame(fmt, rng, load, power_range_db=(0.0, 6.0))
            frames.append((cfg, draw.bursts))
            actions[(carrier, j)] = int(choice)
        plans.append(Plan(carrier, frames, required={j: [] for j in range(count)}))
    marks = layout(plans, gap)
    programs = {}
    for build in builds:
        cars = admit.BUILDS[build]["carriers"]
        p = Program(build)
        used = [pl for pl in plans if pl.carrier < cars]
        start_program(p, banks_for([cfg for pl in used for cfg, _ in pl.frames]))
        host_actions = []
        for plan in used:
            host_actions.append((0, plan.carrier, plan.frames[0][0], False))
            for j in range(1, count):
                cfg, before = plan.frames[j][0], plan.frames[j - 1][0]
                if cfg != before:
                    host_actions.append((gap_sample(marks, j, gap, min(cfg.offset, before.offset)),
                                         plan.carrier, cfg, False))
                if actions[(plan.carrier, j)] == 3:
                    # a flush late in frame j, once frame j - 1 has surely left SIC
                    at = ALIGN * ((marks[j + 1] + cfg.offset + input_frame(cfg) * 9 // 10) // ALIGN)
                    host_actions.append((at, plan.carrier, cfg, True))
        for at, carrier, cfg, flush in sorted(host_actions, key=lambda a: (a[0], a[1])):
            if p.set_carrier(at, carrier, cfg, flush=flush) is not None:
                raise ScenarioError("carrier %d: a command at %d was refused" % (carrier, at))
        programs[build] = p
    # the small build drives carrier 0 alone, so each build is modelled on its own
    cases_by_build = {}
    samples = synthesize(air_of(plans), marks, case_length(plans, marks), rng, noise_for(2))
    for build in builds:
        cars = admit.BUILDS[build]["carriers"]
        used = [pl for pl in plans if pl.carrier < cars]
        cases_by_build[build] = finish("soak_%d" % seed, used, marks, {build: programs[build]}, rng,
                                       gap, samples=samples)
    case = cases_by_build[builds[0]]
    for build in builds[1:]:
        case.programs.update(cases_by_build[build].programs)
        case.spacing.update(cases_by_build[build].spacing)
        if set(cases_by_build[build].lines) - set(case.lines):
            case.lines = cases_by_build[build].lines
    for build in builds:
        cars = admit.BUILDS[build]["carriers"]
        case.extra_files["options_%s.txt" % build] = "+check=%s\n" % ",".join(
            str(c) for c in range(cars))
        # a flush that could meet a frame still in SIC would make that frame uncertain
        spacing = case.spacing[build]
        for plan in plans:
            if plan.carrier >= cars:
                continue
            line = case.lines[plan.carrier]
            for event in programs[build].events[plan.carrier]:
                if not event.flush:
                    continue
                for frame in line.frames:
                    result = line.results.get(frame.number)
                    if result is None or frame.number not in line.ends:
                        continue
                    end = line.ends[frame.number]
                    work = len(result.visits) * (admit.step_cycles(frame.cfg.slot_len,
                                                                   frame.cfg.block_length)
                                                 + (cars - 1) * admit.S_MAX)
                    if end < event.sample < end + work // spacing + 256:
                        raise ScenarioError("carrier %d: the flush at %d may meet frame %d in SIC"
                                            % (plan.carrier, event.sample, frame.number))
    case.truth.append("# actions (carrier, frame): 0 none, 1 new SIC set, 2 retune, 3 flush: %s"
                      % sorted(actions.items()))
    return case


def shape_rate(code):
    return shadow.RATES[code]


CASES = {
    "apb_rules": apb_rules,
    "counters_irq": counters_irq,
    "counter_edges_ports": counter_edges_ports,
    "counter_edges_control": lambda rng, builds: counter_edges_control(rng, ["large"]),
    "counter_edges_sink": counter_edges_sink,
    "counter_edges_duplicates": lambda rng, builds: counter_edges_duplicates(rng, ["large"]),
    "sic_commit": sic_commit,
    "retune": retune,
    "commit_inside": commit_inside,
    "flush_collect": lambda rng, builds: flush_case("flush_collect", rng, builds, "collect"),
    "flush_sic": lambda rng, builds: flush_case("flush_sic", rng, builds, "sic"),
    "flush_can": lambda rng, builds: flush_case("flush_can", rng, ["large"], "sic",
                                                "TOP.rdm_ra_top.fs_can.wr_en"),
    "flush_dec": lambda rng, builds: flush_case("flush_dec", rng, ["large"], "sic",
                                                "TOP.rdm_ra_top.dem_cmd.done"),
    "frame_short": frame_short,
    "header_errors": header_errors,
    "duplicate": duplicate,
    "sink_stall": sink_stall,
    "saturation": saturation,
    "isolation_base": lambda rng, builds: isolation(rng, builds, False),
    "isolation_touch": lambda rng, builds: isolation(rng, builds, True),
    "isolation_stall_base": lambda rng, builds: isolation(rng, builds, False, True),
    "isolation_stall_touch": lambda rng, builds: isolation(rng, builds, True, True),
    "reset_traffic": reset_traffic,
    "reset_short": reset_short,
    "time_sharing": time_sharing,
    "w4_transition": w4_transition,
    "dropped_frames": dropped_frames,
    "worst_load": lambda rng, builds: worst_load(rng, builds, "worst_load", 16, 128, 14, 8, 3),
    "worst_load_ci": lambda rng, builds: worst_load(rng, builds, "worst_load_ci", 5, 48, 4, 8, 1),
    "sub_saturation": sub_saturation,
    "commit_retune_inside": commit_retune_inside,
    "inject_inside_4800": lambda rng, builds: inject_case("inject_inside_4800", rng, builds, 4800,
                                                          "inside"),
    "inject_inside_2400": lambda rng, builds: inject_case("inject_inside_2400", rng, builds, 2400,
                                                          "inside"),
    "inject_last": lambda rng, builds: inject_case("inject_last", rng, builds, 9600, "last"),
    "inject_back": lambda rng, builds: inject_case("inject_back", rng, builds, 9600, "back"),
    "inject_after": lambda rng, builds: inject_case("inject_after", rng, builds, 9600, "after"),
    "inject_idle": lambda rng, builds: inject_case("inject_idle", rng, builds, 4800, "idle"),
    "inject_flush": lambda rng, builds: inject_case("inject_flush", rng, builds, 9600, "flush"),
    "inject_edge_prev": lambda rng, builds: inject_edge("inject_edge_prev", rng, builds, -1),
    "inject_edge_same": lambda rng, builds: inject_edge("inject_edge_same", rng, builds, 0),
    "inject_edge_next": lambda rng, builds: inject_edge("inject_edge_next", rng, builds, 1),
    "inject_edge_wait": lambda rng, builds: inject_wait_edge("inject_edge_wait", rng, builds),
    "flush_due_before": lambda rng, builds: flush_due("flush_due_before", rng, builds, 1),
    "flush_due_same": lambda rng, builds: flush_due("flush_due_same", rng, builds, 0),
    "flush_due_after": lambda rng, builds: flush_due("flush_due_after", rng, builds, -1),
    "frame_edge_zero": lambda rng, builds: frame_edge("frame_edge_zero", rng, builds),
    "frame_edge_max": lambda rng, builds: frame_edge_max("frame_edge_max", rng, ["large"]),
}
for _seed in range(1, 200):
    CASES["soak_%d" % _seed] = (lambda seed: lambda rng, builds: soak(rng, builds, seed))(_seed)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write a host-driven top-level case of the "
                                                 "random-access demodulator.")
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--builds", default="large,small")
    args = parser.parse_args(argv)
    global SEED
    SEED = args.seed
    rng = np.random.default_rng([args.seed, zlib.crc32(args.case.encode())])
    try:
        case = CASES[args.case](rng, args.builds.split(","))
    except (ScenarioError, timeline.TimelineError) as error:
        print("ERROR: %s" % error)
        return 1
    write_case(args.out, case)
    for line in case.truth:
        print(line)
    return 0


if __name__ == "__main__":
    sys.exit(main())
