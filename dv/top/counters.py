import argparse
import dataclasses
import json
import os
import re
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, HERE)

from rdm_model import tx  # noqa: E402
from rdm_model.channel import DeepFade  # noqa: E402
from rdm_model.fixed import channel_rx, shadow  # noqa: E402
from rdm_model.fixed.out import drop as drop_bursts  # noqa: E402
from rdm_model.fixed.counters import (BURST_COUNT, CHANNEL_COUNTERS, DROP_COUNT,  # noqa: E402
                                      FADE_ONSETS, FALSE_ALARMS, OVERRUN_COUNT, Counters,
                                      stalled_drops)
from rdm_model.fixed.frm import LOST, NO_POSTAMBLE, NORMAL, TRUNCATED  # noqa: E402
from rdm_model.fixed.vectors import SETTLE, Scenario, write_lines, write_top  # noqa: E402
from reconfig import host_setup, segment  # noqa: E402
from scenarios import (BANKS, ScenarioError, block_end_stamp, case_rng,  # noqa: E402
                       commands_of, expect_causes, freeze, frequency_plan, model_run,
                       read_accesses, spacing, variant)

HEADER = os.path.join(HERE, "..", "..", "include", "rdm_regs.h")
BUILD_PARAMS = {"large": (48, 96, 8192), "small": (8, 16, 2048)}   # NUM_CH, RATE_BUDGET, words
PAGE_WORDS = 16
OUTPUT_QUEUE_WORDS = 8


# REGISTER HEADER

def read_header(path=HEADER):
    """Every numeric #define of the software header, by name."""
    values = {}
    with open(path) as header:
        for line in header:
            match = re.match(r"#define\s+(RDM_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*(/\*.*)?$", line)
            if match:
                values[match.group(1)] = int(match.group(2), 0)
    return values


REG = read_header()


def reg(name):
    if "RDM_" + name not in REG:
        raise SystemExit("include/rdm_regs.h defines no RDM_%s" % name)
    return REG["RDM_" + name]


def channel_reg(ch, name):
    return reg("CH_BASE") + reg("CH_STRIDE") * ch + reg(name)


IRQ_APPLY_DONE = reg("IRQ_APPLY_DONE")
IRQ_COMMIT_REFUSED = reg("IRQ_COMMIT_REFUSED")
IRQ_BURST_DROPPED = reg("IRQ_BURST_DROPPED")
IRQ_INPUT_OVERRUN = reg("IRQ_INPUT_OVERRUN")
IRQ_INTERNAL_OVERFLOW = reg("IRQ_INTERNAL_OVERFLOW")


def counter_address(key):
    ch, name = key
    return reg(name) if ch is None else channel_reg(ch, "CH_" + name)


# HOST ACCESSES

class Plan:
    """Host accesses of a case, and the rules that the check applies to the harness log.

    Reads of kind R are compared by the harness. Reads of kind L are only logged, and rules
    name them by their index in the plan.
    """

    def __init__(self, build):
        self.build = build
        self.accesses = []     # [sample, kind, addr, data, pslverr or None]
        self.rules = []

    def write(self, sample, addr, data, error=0):
        self.accesses.append([sample, "W", addr, data & 0xFFFFFFFF, error])

    def read(self, sample, addr, value, error=0):
        self.accesses.append([sample, "R", addr, value & 0xFFFFFFFF, error])
        return len(self.accesses) - 1

    def status(self, sample, value, pin=None):
        """A read of IRQ_STATUS; the check compares irq with it and IRQ_ENABLE at every such
        read, and pin also states the level that the case was built for."""
        index = self.read(sample, reg("IRQ_STATUS"), value)
        if pin is not None:
            self.rule("pin", read=index, value=pin)

    def log(self, sample, addr):
        self.accesses.append([sample, "L", addr, 0, 0])
        return len(self.accesses) - 1

    def rule(self, kind, **fields):
        self.rules.append(dict(kind=kind, **fields))

    def quiet_reads(self, sample):
        """Two reads of ID first, so that no sample is newer than a few cycles at the counters."""
        for _ in range(2):
            self.read(sample, reg("ID"), reg("ID_VALUE"))

    def counters(self, sample, model, keys):
        for key in keys:
            self.read(sample, counter_address(key), model.value(key, sample))

    def clear(self, sample, model, key, data):
        self.write(sample, counter_address(key), data)
        model.clear(key, sample)
        self.read(sample, counter_address(key), 0)


def counter_keys(channels):
    return [(ch, name) for ch in channels for name in CHANNEL_COUNTERS] + \
        [(None, DROP_COUNT), (None, OVERRUN_COUNT)]


def save(directory, plan, base=(), spacing_cycles=None, options="", lead=()):
    """apb.txt in sample order with the case's own accesses after the model's at one sample,
    and plan.json with the same order for the check. The plan accesses whose indices are in
    lead go ahead of every other access at their sample."""
    merged = [[s, k, a, d, e] for s, k, a, d, e in base] + plan.accesses
    shift = len(base)
    first = {shift + n for n in lead}
    order = sorted(range(len(merged)), key=lambda n: (merged[n][0], n not in first))
    index = {old: new for new, old in enumerate(order)}
    accesses = [merged[n] for n in order]
    rules = []
    for rule in plan.rules:
        moved = dict(rule)
        for field in ("reads", "read"):
            if field in moved:
                value = moved[field]
                moved[field] = ([index[shift + n] for n in value] if isinstance(value, list)
                                else index[shift + value])
        rules.append(moved)
    with open(os.path.join(directory, "apb.txt"), "w") as out:
        out.write("# sample W addr data [pslverr], sample R addr expected [pslverr], "
                  "or sample L addr 0 (logged only)\n")
        for sample, kind, addr, data, error in accesses:
            fields = [sample, kind, addr, data] + ([] if error is None else [error])
            out.write(" ".join(str(f) for f in fields) + "\n")
    with open(os.path.join(directory, "plan.json"), "w") as out:
        json.dump({"accesses": accesses, "rules": rules}, out)
    with open(os.path.join(directory, "spacing_%s.txt" % plan.build), "w") as out:
        out.write("%d\n" % spacing_cycles)
    with open(os.path.join(directory, "options.txt"), "w") as out:
        out.write(options + "\n")


def model_accesses(directory):
    """The model's accesses (coefficients, commands, closing reads) without its counter reads,
    which the case replaces with counts that know about its clears and drops."""
    accesses = read_accesses(os.path.join(directory, "apb.txt"))
    drop = {counter_address((ch, name)) for ch in range(64) for name in CHANNEL_COUNTERS}
    return [a for a in accesses if not (a[1] == "R" and a[2] in drop)]


def quiet_points(model, first, last, settle=SETTLE, step=250):
    points = []
    for sample in range(first, last, step):
        if model.quiet(sample, settle) and (not points or sample - points[-1] >= settle):
            points.append(sample)
    return points


def write_expected(directory, ch, bursts):
    with open(os.path.join(directory, "expected_%d.txt" % ch), "w") as out:
        out.write("# tdata tuser tlast\n")
        for n, burst in enumerate(bursts):
            if n:
                out.write("\n")
            for data, user, last in burst:
                out.write("%d %d %d\n" % (data, user, last))


def silent_case(directory, count, channel=0):
    """Zero samples and one expected channel with no burst."""
    os.makedirs(directory, exist_ok=True)
    with open(os.path.join(directory, "samples.txt"), "w") as out:
        out.write("# I Q\n" + "0 0\n" * count)
    write_expected(directory, channel, [])


# RESET VALUES

def reset_values(rng, build, directory):
    """Every readable register right after reset, with the values software takes from the
    header; channels at and above NUM_CH refuse the access."""
    num_ch, budget, words = BUILD_PARAMS[build]
    silent_case(directory, 400)
    plan = Plan(build)
    plan.read(0, reg("ID"), reg("ID_VALUE"))
    build_value = ((num_ch << reg("BUILD_NUM_CH_SHIFT")) & reg("BUILD_NUM_CH_MASK")) | \
        ((budget << reg("BUILD_RATE_SHIFT")) & reg("BUILD_RATE_MASK")) | \
        (((words // PAGE_WORDS) << reg("BUILD_PAGES_SHIFT")) & reg("BUILD_PAGES_MASK"))
    plan.read(0, reg("BUILD"), build_value)

    globals_ = sorted(name[4:-6] for name in REG
                      if name.endswith("_RESET") and not name.startswith("RDM_CH_"))
    per_channel = sorted(name[4:-6] for name in REG
                         if name.endswith("_RESET") and name.startswith("RDM_CH_"))
    if len(globals_) < 9 or len(per_channel) < 8:
        raise ScenarioError("the header lists %d global and %d channel reset values"
                            % (len(globals_), len(per_channel)))
    for name in globals_:
        plan.read(0, reg(name), reg(name + "_RESET"))
    for ch in range(num_ch):
        for name in per_channel:
            plan.read(0, channel_reg(ch, name), reg(name + "_RESET"))
    for name in per_channel:
        plan.read(0, channel_reg(num_ch, name), 0, error=1)

    # the same after samples, with no channel enabled
    plan.read(300, reg("SAMPLE_COUNT"), 300)
    for name in globals_:
        if name != "SAMPLE_COUNT":
            plan.read(300, reg(name), reg(name + "_RESET"))
    save(directory, plan, spacing_cycles=20)


# INTERRUPT CAUSES WITHOUT TRAFFIC

def irq_causes(rng, build, directory):
    """APPLY_DONE and COMMIT_REFUSED set, masked, cleared and raised again."""
    scenario = Scenario(rng)
    home = scenario.channel_set(2, 9600, 20000.0, -20.0)
    off = variant(home, enable=False)
    scenario.command(2, 2000, "COMMIT", home)
    scenario.command(2, 5000, "COMMIT", off)
    scenario.command(2, 8000, "FLUSH", home)
    scenario.last_sample = 5000
    freeze(scenario)
    results = write_top(directory, scenario, BANKS)
    if len(results[2].injections) != 3 or results[2].refused:
        raise ScenarioError("channel 2 did not take its three commands")
    last = len(scenario.samples) - 1
    plan = Plan(build)
    status = reg("IRQ_STATUS")
    enable = reg("IRQ_ENABLE")
    command = reg("COMMAND")
    refused_channel = 63

    state = plan.status
    state(0, 0, pin=0)
    plan.write(0, enable, reg("IRQ_ALL"))
    plan.read(0, enable, reg("IRQ_ALL"))
    state(0, 0, pin=0)
    plan.write(0, enable, 0)
    plan.read(0, enable, 0)

    # COMMIT_REFUSED: a channel beyond every build, then both bits on a real channel
    plan.write(200, command, refused_channel | reg("COMMAND_COMMIT"), error=1)
    state(200, IRQ_COMMIT_REFUSED, pin=0)
    plan.write(200, enable, IRQ_COMMIT_REFUSED)
    state(200, IRQ_COMMIT_REFUSED, pin=1)
    plan.write(200, status, reg("IRQ_ALL") & ~IRQ_COMMIT_REFUSED)
    state(200, IRQ_COMMIT_REFUSED, pin=1)
    plan.write(200, status, IRQ_COMMIT_REFUSED)
    state(200, 0, pin=0)
    plan.write(400, command, 2 | reg("COMMAND_COMMIT") | reg("COMMAND_FLUSH"), error=1)
    state(400, IRQ_COMMIT_REFUSED, pin=1)
    plan.write(400, enable, 0)
    state(400, IRQ_COMMIT_REFUSED, pin=0)
    plan.write(400, status, IRQ_COMMIT_REFUSED)
    state(400, 0, pin=0)

    # APPLY_DONE: enable, disable and flush the same channel, with the cause masked in turn
    plan.write(1000, enable, IRQ_APPLY_DONE)
    state(1000, 0, pin=0)
    state(4000, IRQ_APPLY_DONE, pin=1)
    plan.write(4000, status, IRQ_APPLY_DONE)
    state(4000, 0, pin=0)
    plan.write(4500, enable, 0)
    state(7000, IRQ_APPLY_DONE, pin=0)
    plan.write(7000, enable, IRQ_APPLY_DONE | IRQ_BURST_DROPPED)
    state(7000, IRQ_APPLY_DONE, pin=1)
    plan.write(7000, status, reg("IRQ_ALL"))
    state(7000, 0, pin=0)
    state(last, IRQ_APPLY_DONE, pin=1)
    for sample in (0, 1000, 7000, last):
        plan.read(sample, reg("SAMPLE_COUNT"), sample)
    save(directory, plan, model_accesses(directory), spacing(scenario, build))


# COUNTS ACROSS TRAFFIC, APPLIES AND FLUSHES

def traffic(rng, build, directory):
    """Every end cause and fade onsets on two channels, an apply and a flush, read between
    bursts and cleared in turn."""
    scenario = Scenario(rng, ebn0_db=25.0)
    centres = frequency_plan([9600, 4800])
    a = scenario.channel_set(1, 9600, centres[0], -20.0, rows=4, cols=8, max_blocks=2,
                             fade_limit=24)
    b = scenario.channel_set(3, 4800, centres[1], -20.0, rows=4, cols=8, max_blocks=3)
    scenario.command(1, 0, "COMMIT", a)
    scenario.command(3, 0, "COMMIT", b)

    end = scenario.burst(1, a, 1500, blocks=2)
    end = scenario.burst(1, a, end + 2500, blocks=2, deep_fades=[DeepFade(75, 12, 30.0)])
    wrong_post = variant(a, postamble=tx.random_word(rng, 16))
    end = scenario.burst(1, wrong_post, end + 2500, blocks=2)
    end = scenario.burst(1, a, end + 2500, blocks=2, deep_fades=[DeepFade(75, 60, 30.0)])
    wider = variant(a, rows=8, cols=8)
    scenario.command(1, end + 1500, "COMMIT", wider)
    scenario.burst(1, wider, end + 4000, blocks=1)

    end = scenario.burst(3, b, 3000, blocks=2)
    end = scenario.burst(3, b, end + 4000, blocks=3)
    scenario.burst(3, b, end + 4000, blocks=1)
    freeze(scenario)
    traced = model_run(scenario, 3, trace=True)
    scenario.command(3, block_end_stamp(traced, 1, 1, 4, 8) + 2, "FLUSH", b)

    results = write_top(directory, scenario, BANKS)
    expect_causes(results, {1: [NORMAL, NORMAL, NO_POSTAMBLE, LOST, NORMAL],
                            3: [NORMAL, TRUNCATED, NORMAL]})
    onsets = results[1].onset_stamps
    fades = [(results[1].open_stamps[n], results[1].close_stamps[n]) for n in (1, 3)]
    if not all(any(first <= s <= last for s in onsets) for first, last in fades):
        raise ScenarioError("a deep fade on channel 1 gave no fade onset")

    model = Counters()
    for ch, result in results.items():
        model.add_channel(ch, result)
    last = len(scenario.samples) - 1
    points = quiet_points(model, 1000, last - SETTLE) + [last]
    if len(points) < 5:
        raise ScenarioError("only %d quiet points" % len(points))

    plan = Plan(build)
    keys = counter_keys([0, 1, 3])
    # Each clear goes to the first point where its count is not zero; an all-ones write
    # shows that no bit of the count can be loaded.
    clears = [((1, BURST_COUNT), 0xFFFFFFFF), ((1, FADE_ONSETS), 0), ((3, BURST_COUNT), 0xA5A5A5A5),
              ((1, FALSE_ALARMS), 0x00000001), ((1, BURST_COUNT), 0x80000000)]
    for sample in points:
        plan.quiet_reads(sample)
        plan.counters(sample, model, keys)
        plan.status(sample, IRQ_APPLY_DONE)
        plan.read(sample, reg("SAMPLE_COUNT"), sample)
        if sample == points[0]:
            plan.clear(sample, model, (None, DROP_COUNT), 0xFFFFFFFF)
            plan.clear(sample, model, (None, OVERRUN_COUNT), 0x12345678)
        elif clears and sample != last and model.value(clears[0][0], sample):
            key, data = clears.pop(0)
            plan.clear(sample, model, key, data)
            plan.counters(sample, model, keys)
    if clears:
        raise ScenarioError("%d clears found no count to clear" % len(clears))
    save(directory, plan, model_accesses(directory), spacing(scenario, build))


# DROPS AT A STALLED SINK

def drops(rng, build, directory):
    """The sink is stalled from the start until well after three bursts are lost. Channel 1
    (quota 2, bursts of one page) loses bursts at OPEN, and channel 5 (quota 3, bursts of two
    pages) loses one at its seventeenth word.

    Channel 5 closes the first burst, so the output queue of eight words (output unit design
    note, Drain) fills with words of its first page and frees nothing of channel 1.
    """
    scenario = Scenario(rng, ebn0_db=25.0)
    centres = frequency_plan([9600, 9600])
    short = scenario.channel_set(1, 9600, centres[0], -20.0, rows=4, cols=4, post_len=12,
                                 post_win=4, max_blocks=1)
    long_ = scenario.channel_set(5, 9600, centres[1], -20.0, rows=8, cols=8, max_blocks=4)
    scenario.command(1, 0, "COMMIT", short)
    scenario.command(5, 0, "COMMIT", long_)

    starts = {1: [23000, 29500, 36000, 48000, 60000], 5: [1500, 24000, 60500]}
    blocks = {1: [1] * 5, 5: [4, 4, 1]}
    sets = {1: short, 5: long_}
    ends = {}
    for ch in (1, 5):
        ends[ch] = [scenario.burst(ch, sets[ch], s, blocks=n)
                    for s, n in zip(starts[ch], blocks[ch])]
    freeze(scenario)
    release = 57000

    results = write_top(directory, scenario, BANKS)
    expect_causes(results, {1: [NORMAL] * 5, 5: [NORMAL] * 3})
    model = Counters()
    quotas = {ch: shadow.quota(shadow.from_channel_set(sets[ch])) for ch in results}
    dropped = stalled_drops(results, quotas, release, OUTPUT_QUEUE_WORDS)
    for ch, result in results.items():
        model.add_channel(ch, result, dropped=dropped[ch])
        write_expected(directory, ch, drop_bursts(result.bursts, dropped[ch]))
    if dropped != {1: {2, 3}, 5: {1}}:
        raise ScenarioError("the stall drops %r, built for 1: {2, 3}, 5: {1}" % dropped)

    last = len(scenario.samples) - 1
    points = quiet_points(model, 1000, last - SETTLE, step=100) + [last]
    opens, closes = results[1].open_stamps, results[1].close_stamps
    before = [p for p in points if p < opens[0]]
    between = [p for p in points if max(closes[2], results[5].close_stamps[1]) < p < opens[3]]
    stalled = [p for p in points if closes[3] < p < release - 1000]
    after = [p for p in points if p > release + SETTLE]
    if not (before and between and stalled and after):
        raise ScenarioError("a quiet point is missing around the drops")

    plan = Plan(build)
    drop_key = (None, DROP_COUNT)
    plan.write(0, reg("IRQ_ENABLE"), IRQ_BURST_DROPPED)
    plan.status(before[0], IRQ_APPLY_DONE, pin=0)

    # after two drops: W1C of the cause, and DROP_COUNT read and cleared
    sample = between[0]
    plan.quiet_reads(sample)
    plan.read(sample, reg("DROP_COUNT"), model.value(drop_key, sample))
    plan.status(sample, IRQ_APPLY_DONE | IRQ_BURST_DROPPED, pin=1)
    plan.write(sample, reg("IRQ_STATUS"), IRQ_BURST_DROPPED)
    plan.status(sample, IRQ_APPLY_DONE, pin=0)
    plan.clear(sample, model, drop_key, 0)
    for ch in (1, 5):
        plan.counters(sample, model, [(ch, FALSE_ALARMS), (ch, FADE_ONSETS)])

    # the third drop raises the cause again, still stalled
    sample = stalled[0]
    plan.quiet_reads(sample)
    plan.read(sample, reg("DROP_COUNT"), model.value(drop_key, sample))
    plan.status(sample, IRQ_APPLY_DONE | IRQ_BURST_DROPPED, pin=1)
    plan.write(sample, reg("IRQ_ENABLE"), 0)
    plan.status(sample, IRQ_APPLY_DONE | IRQ_BURST_DROPPED, pin=0)

    # drained after the release
    for sample in after:
        plan.quiet_reads(sample)
        plan.counters(sample, model, counter_keys([1, 5]))
        plan.status(sample, IRQ_APPLY_DONE | IRQ_BURST_DROPPED, pin=0)

    with open(os.path.join(directory, "stall.txt"), "w") as stalls:
        stalls.write("# from_sample length\n0 %ds\n" % release)
    save(directory, plan, model_accesses(directory), spacing(scenario, build))


# EVENTS OF SEVERAL CHANNELS IN CONSECUTIVE CYCLES

def aligned(rng, build, directory):
    """Three channels on one carrier with one set, restarted on one sample, so that every
    counter event comes in consecutive slots of the same sweep.

    The channel plan is no legal one, but the datapath of each channel is still exact. The
    sink is stalled from the start. The output queue takes the first bursts, the next ones
    wait in the pool, and the last burst before the release is dropped at OPEN on every
    channel.
    """
    channels = (0, 3, 7)
    release = 34000
    scenario = Scenario(rng, ebn0_db=25.0)
    cs = scenario.channel_set(channels[0], 9600, 30000.0, -20.0, rows=4, cols=4, post_len=12,
                              post_win=4, max_blocks=1, fade_limit=24)
    for ch in channels[1:]:
        scenario.channel_set(ch, 9600, 30000.0, -20.0)
    for ch in channels:
        scenario.command(ch, 0, "COMMIT", cs)
    wrong_post = variant(cs, postamble=tx.random_word(rng, 12))
    sent = [(1500, cs, ()), (8000, wrong_post, ()), (14500, cs, [DeepFade(50, 12, 30.0)]),
            (21000, cs, ()), (27500, cs, ()), (36000, cs, ())]
    for start, shape, fades in sent:
        scenario.burst(channels[0], shape, start, blocks=1, deep_fades=fades)
    freeze(scenario)

    results = write_top(directory, scenario, BANKS)
    causes = [NORMAL, NO_POSTAMBLE, NORMAL, NORMAL, NORMAL, NORMAL]
    expect_causes(results, {ch: causes for ch in channels})
    first = results[channels[0]]
    for ch in channels:
        if (results[ch].close_stamps != first.close_stamps
                or results[ch].onset_stamps != first.onset_stamps):
            raise ScenarioError("channel %d is not aligned with channel %d" % (ch, channels[0]))
    if not any(first.open_stamps[2] <= s <= first.close_stamps[2] for s in first.onset_stamps):
        raise ScenarioError("the deep fade gave no fade onset")
    quotas = {ch: shadow.quota(shadow.from_channel_set(cs)) for ch in channels}
    dropped = stalled_drops(results, quotas, release, OUTPUT_QUEUE_WORDS)
    if not all(4 in dropped[ch] for ch in channels):
        raise ScenarioError("the stall drops %r, built for burst 4 on every channel" % dropped)
    model = Counters()
    for ch in channels:
        model.add_channel(ch, results[ch], dropped=dropped[ch])
        write_expected(directory, ch, drop_bursts(results[ch].bursts, dropped[ch]))
    with open(os.path.join(directory, "stall.txt"), "w") as stalls:
        stalls.write("# from_sample length\n0 %ds\n" % release)

    last = len(scenario.samples) - 1
    points = quiet_points(model, 1000, last - SETTLE) + [last]
    stalled = [p for p in points if p < release - 1000]
    after = [p for p in points if p > release + SETTLE]
    if len(stalled) < 4 or not after:
        raise ScenarioError("too few quiet points")
    # FALSE_ALARMS is read after the release only; stalled_alarms reads it during a stall
    plan = Plan(build)
    keys = [(ch, FADE_ONSETS) for ch in channels] + [(None, DROP_COUNT)]
    for sample in stalled:
        plan.quiet_reads(sample)
        plan.counters(sample, model, keys)
    for sample in after:
        plan.quiet_reads(sample)
        plan.counters(sample, model, counter_keys(channels))
        plan.status(sample, IRQ_APPLY_DONE | IRQ_BURST_DROPPED)
        if sample != last:
            for ch in channels:
                plan.clear(sample, model, (ch, BURST_COUNT), 0xFFFFFFFF)
    save(directory, plan, model_accesses(directory), spacing(scenario, build))


# BURSTS DELIVERED IN CONSECUTIVE CYCLES

def back_to_back(rng, build, directory):
    """Bursts lost before their first block are a status word alone. Three aligned channels
    queue four each behind a stalled sink, and a sink that is always ready then takes one
    status word a cycle, so BURST_COUNT and FALSE_ALARMS see an event in every cycle."""
    channels = (0, 3, 7)
    release = 30000
    scenario = Scenario(rng, ebn0_db=25.0)
    cs = scenario.channel_set(channels[0], 9600, 30000.0, -20.0, rows=4, cols=4, post_len=12,
                              post_win=4, max_blocks=32, fade_limit=4)
    for ch in channels[1:]:
        scenario.channel_set(ch, 9600, 30000.0, -20.0)
    for ch in channels:
        scenario.command(ch, 0, "COMMIT", cs)
    start = 1500
    for _ in range(4):
        start = scenario.burst(channels[0], cs, start, blocks=1,
                               deep_fades=[DeepFade(48, 40, 30.0)]) + 2500
    scenario.burst(channels[0], cs, release + 2000, blocks=1)
    freeze(scenario)

    results = write_top(directory, scenario, BANKS)
    expect_causes(results, {ch: [LOST] * 4 + [NORMAL] for ch in channels})
    first = results[channels[0]]
    for ch in channels:
        if results[ch].close_stamps != first.close_stamps:
            raise ScenarioError("channel %d is not aligned with channel %d" % (ch, channels[0]))
        if any(len(burst) != 1 for burst in results[ch].bursts[:4]):
            raise ScenarioError("a lost burst of channel %d carries payload" % ch)
    quotas = {ch: shadow.quota(shadow.from_channel_set(cs)) for ch in channels}
    if any(stalled_drops(results, quotas, release, OUTPUT_QUEUE_WORDS).values()):
        raise ScenarioError("the stall drops a burst")
    model = Counters()
    for ch in channels:
        model.add_channel(ch, results[ch])
    with open(os.path.join(directory, "stall.txt"), "w") as stalls:
        stalls.write("# from_sample length\n0 %ds\n" % release)

    last = len(scenario.samples) - 1
    points = [p for p in quiet_points(model, 1000, last - SETTLE) if p > release + SETTLE]
    if not points:
        raise ScenarioError("no quiet point after the release")
    plan = Plan(build)
    for sample in points + [last]:
        plan.quiet_reads(sample)
        plan.counters(sample, model, counter_keys(channels))
    save(directory, plan, model_accesses(directory), spacing(scenario, build), "+ready=100")


# FALSE ALARMS AT A STALLED SINK

def stalled_alarms(rng, build, directory):
    """A burst closed as NO_POSTAMBLE and one closed as LOST while the sink is stalled count
    as false alarms when they close, before the sink takes them."""
    release = 24000
    scenario = Scenario(rng, ebn0_db=25.0)
    cs = scenario.channel_set(2, 9600, -40000.0, -20.0, rows=4, cols=8, max_blocks=2,
                              fade_limit=24)
    scenario.command(2, 0, "COMMIT", cs)
    wrong_post = variant(cs, postamble=tx.random_word(rng, 16))
    end = scenario.burst(2, wrong_post, 1500, blocks=2)
    scenario.burst(2, cs, end + 2500, blocks=2, deep_fades=[DeepFade(75, 60, 30.0)])
    scenario.burst(2, cs, release + 2000, blocks=1)
    freeze(scenario)
    results = write_top(directory, scenario, BANKS)
    expect_causes(results, {2: [NO_POSTAMBLE, LOST, NORMAL]})
    quota = shadow.quota(shadow.from_channel_set(cs))
    if stalled_drops(results, {2: quota}, release, OUTPUT_QUEUE_WORDS)[2]:
        raise ScenarioError("the stall drops a burst")
    model = Counters()
    model.add_channel(2, results[2])
    with open(os.path.join(directory, "stall.txt"), "w") as stalls:
        stalls.write("# from_sample length\n0 %ds\n" % release)

    last = len(scenario.samples) - 1
    points = quiet_points(model, 1000, last - SETTLE) + [last]
    stalled = [p for p in points if results[2].close_stamps[0] < p < release - 1000]
    after = [p for p in points if p > release + SETTLE]
    if len(stalled) < 2 or not after:
        raise ScenarioError("too few quiet points")
    plan = Plan(build)
    for sample in stalled + after:
        plan.quiet_reads(sample)
        plan.counters(sample, model, [(2, FALSE_ALARMS), (2, FADE_ONSETS)])
    for sample in after:
        plan.counters(sample, model, counter_keys([2]))
    save(directory, plan, model_accesses(directory), spacing(scenario, build))


# INPUT OVERRUN

def overrun(rng, build, directory):
    """Zero samples on two enabled channels, presented every cycle. Every sample is either
    accepted or counted lost, and INPUT_OVERRUN follows. A reset clears the count, and the
    channels are enabled again after it."""
    count = 4000
    reset = 3000
    scenario = Scenario(rng)
    sets = {}
    for ch, hertz in ((0, -50000.0), (4, 50000.0)):
        sets[ch] = scenario.channel_set(ch, 2400, hertz, -20.0)
        scenario.command(ch, 0, "COMMIT", sets[ch])
    zeros = np.zeros((count, 2), dtype=np.int64)
    scenario.synthesize = lambda: zeros
    scenario.samples = zeros
    results = write_top(directory, scenario, BANKS)
    if any(result.bursts for result in results.values()):
        raise ScenarioError("the model found a burst in zeros")
    write_lines(os.path.join(directory, "reset.txt"), "before_sample cycles", [(reset, 16)])

    plan = Plan(build)
    status = reg("IRQ_STATUS")
    lost_mask = reg("IRQ_ALL") & ~IRQ_INTERNAL_OVERFLOW
    cleared = []
    for sample, clear in ((500, False), (1200, True), (2000, True), (reset - 1, False),
                          (count - 1, False)):
        if sample == count - 1:
            cleared = []
        plan.quiet_reads(sample)
        accepted = plan.log(sample, reg("SAMPLE_COUNT"))
        lost = plan.log(sample, reg("OVERRUN_COUNT"))
        seen = plan.log(sample, status)
        presented = sample - (reset if sample > reset else 0)
        plan.rule("sum", reads=[accepted, lost] + cleared, value=presented)
        plan.rule("masked", read=seen, mask=lost_mask, value=IRQ_APPLY_DONE | IRQ_INPUT_OVERRUN)
        plan.rule("nonzero", read=lost)
        plan.rule("nonzero", read=accepted)
        if sample == 500:
            plan.rule("pin", read=seen, value=0)
            plan.write(sample, reg("IRQ_ENABLE"), IRQ_INPUT_OVERRUN)
            plan.rule("pin", read=plan.log(sample, status), value=1)
        if clear:
            cleared.append(lost)
            plan.write(sample, reg("OVERRUN_COUNT"), 0xFFFFFFFF)
            plan.read(sample, reg("OVERRUN_COUNT"), 0)
            plan.write(sample, status, IRQ_INPUT_OVERRUN)
            seen = plan.log(sample, status)
            plan.rule("masked", read=seen, mask=lost_mask, value=IRQ_APPLY_DONE)
            plan.rule("pin", read=seen, value=0)

    # right after the reset, then both channels enabled again
    plan.read(reset, reg("ID"), reg("ID_VALUE"))
    plan.read(reset, reg("OVERRUN_COUNT"), 0)
    plan.read(reset, reg("SAMPLE_COUNT"), 1)
    plan.status(reset, 0, pin=0)
    plan.read(reset, reg("IRQ_ENABLE"), 0)
    for ch, cs in sets.items():
        for index, word in enumerate(shadow.to_words(shadow.from_channel_set(cs))):
            plan.write(reset + 100, channel_reg(ch, "SH_CTRL") + 4 * index, word)
        plan.write(reset + 100, reg("COMMAND"), ch | reg("COMMAND_COMMIT"))
    plan.write(reset + 100, reg("IRQ_ENABLE"), IRQ_INPUT_OVERRUN)
    base = [access for access in model_accesses(directory) if access[0] < reset]
    save(directory, plan, base, 1)


# RESET IN MID-TRAFFIC

def reset_traffic(rng, build, directory):
    """Counts before a reset, zero right after it, and counts of the next segment only.

    Both channels are inside a burst on the air at the reset, and are configured again after
    it. Every burst closed before the reset has left by then, so the harness compares that
    segment whole.
    """
    scenario = Scenario(rng, ebn0_db=25.0)
    centres = frequency_plan([9600, 4800])
    a = scenario.channel_set(1, 9600, centres[0], -20.0, rows=4, cols=8, max_blocks=2,
                             fade_limit=24)
    b = scenario.channel_set(3, 4800, centres[1], -20.0, rows=4, cols=8, max_blocks=3)
    wrong_post = variant(a, postamble=tx.random_word(rng, 16))
    reset = 32000

    # before the reset
    scenario.command(1, 0, "COMMIT", a)
    scenario.command(3, 0, "COMMIT", b)
    scenario.burst(1, a, 1500, blocks=2, deep_fades=[DeepFade(75, 12, 30.0)])
    scenario.burst(1, wrong_post, 12000, blocks=2)
    scenario.burst(3, b, 3000, blocks=2)
    crossing = {1: 27000, 3: 23500}
    scenario.burst(1, a, crossing[1], blocks=2)
    scenario.burst(3, b, crossing[3], blocks=2)

    # after it
    scenario.command(1, reset + 100, "COMMIT", a)
    scenario.command(3, reset + 200, "COMMIT", b)
    scenario.burst(1, a, reset + 5000, blocks=2)
    scenario.burst(1, a, reset + 15000, blocks=2, deep_fades=[DeepFade(75, 60, 30.0)])
    scenario.burst(1, a, reset + 28000, blocks=1)
    scenario.burst(3, b, reset + 12000, blocks=1)
    scenario.burst(3, b, reset + 26000, blocks=2)
    freeze(scenario)
    total = len(scenario.samples)
    traced = model_run(segment(scenario, reset, total), 3, trace=True)
    scenario.command(3, reset + block_end_stamp(traced, 1, 1, 4, 8) + 2, "FLUSH", b)

    # segment after the reset as an ordinary case, the one before it compared whole
    before = segment(scenario, 0, reset)
    after = segment(scenario, reset, total)
    results = write_top(directory, after, BANKS)
    earlier = {ch: channel_rx.run(before.samples, commands_of(before, ch), BANKS, channel=ch)
               for ch in (1, 3)}
    expect_causes(earlier, {1: [NORMAL, NO_POSTAMBLE], 3: [NORMAL]})
    expect_causes(results, {1: [NORMAL, LOST, NORMAL], 3: [NORMAL, TRUNCATED]})
    if not all(result.open_at_end for result in earlier.values()):
        raise ScenarioError("a channel is not inside a burst at the reset")
    if any(stamp > reset - SETTLE for result in earlier.values() for stamp in result.close_stamps):
        raise ScenarioError("a burst closes too close to the reset to drain")
    if not earlier[1].onset_stamps or not results[1].onset_stamps:
        raise ScenarioError("channel 1 has no fade onset on one side of the reset")
    for ch, result in earlier.items():
        write_lines(os.path.join(directory, "expected_%d_0.txt" % ch), "tdata tuser tlast",
                    [row for n, burst in enumerate(result.bursts)
                     for row in ([None] if n else []) + list(burst)])
    base = host_setup(before, 0)
    base += [(sample + reset, kind, addr, data, error)
             for sample, kind, addr, data, error in model_accesses(directory)]
    write_lines(os.path.join(directory, "samples.txt"), "I Q", scenario.samples)
    write_lines(os.path.join(directory, "reset.txt"), "before_sample cycles", [(reset, 16)])

    model = Counters()
    for ch in (1, 3):
        model.add_channel(ch, earlier[ch], cut=reset)
        model.add_burst(crossing[ch], reset)
    model.reset(reset)
    for ch in (1, 3):
        model.add_channel(ch, results[ch], shift=reset)
    last = total - 1
    points = quiet_points(model, 1000, last - SETTLE) + [last]
    ahead = [p for p in points if p < reset]
    behind = [p for p in points if p > reset]
    if not ahead or len(behind) < 3:
        raise ScenarioError("too few quiet points around the reset")

    plan = Plan(build)
    keys = counter_keys([1, 3])
    plan.write(0, reg("IRQ_ENABLE"), IRQ_APPLY_DONE)
    for sample in ahead:
        plan.quiet_reads(sample)
        plan.counters(sample, model, keys)
        plan.status(sample, IRQ_APPLY_DONE, pin=1)
    if not all(model.value((ch, BURST_COUNT), ahead[-1]) for ch in (1, 3)):
        raise ScenarioError("no burst is counted before the reset")

    # the first accesses after reset, following the model's ID read
    plan.counters(reset, model, keys)
    plan.status(reset, 0, pin=0)
    plan.read(reset, reg("IRQ_ENABLE"), 0)
    plan.read(reset, reg("SAMPLE_COUNT"), 1)
    plan.write(reset, reg("IRQ_ENABLE"), IRQ_APPLY_DONE)

    clears = [((1, BURST_COUNT), 0xFFFFFFFF), ((3, BURST_COUNT), 0x5A5A5A5A)]
    for sample in behind:
        plan.quiet_reads(sample)
        plan.counters(sample, model, keys)
        plan.status(sample, IRQ_APPLY_DONE, pin=1)
        if clears and sample != last and model.value(clears[0][0], sample):
            key, data = clears.pop(0)
            plan.clear(sample, model, key, data)
    if clears:
        raise ScenarioError("%d clears found no count to clear" % len(clears))
    save(directory, plan, base, spacing(scenario, build), "+segments=whole")


@dataclasses.dataclass
class Case:
    builder: object
    builds: tuple = ("large", "small")


CASES = {
    "reset_values": Case(reset_values),
    "irq": Case(irq_causes),
    "traffic": Case(traffic),
    "drop": Case(drops),
    "overrun": Case(overrun),
    "aligned": Case(aligned),
    "back_to_back": Case(back_to_back),
    "stalled_alarms": Case(stalled_alarms),
    "reset_traffic": Case(reset_traffic),
}


def generate(name, out, seed, attempts=4):
    for build in CASES[name].builds:
        directory = os.path.join(out, "%s_%s" % (name, build))
        for attempt in range(attempts):
            try:
                os.makedirs(directory, exist_ok=True)
                CASES[name].builder(case_rng(seed, name, attempt), build, directory)
                print("%s: written" % directory)
                break
            except (ScenarioError, ValueError) as error:
                print("%s attempt %d: %s" % (directory, attempt, error))
        else:
            raise SystemExit("%s: no draw met the case's intent" % name)


# CHECK OF THE HARNESS LOG

def check(directory, log_path):
    with open(os.path.join(directory, "plan.json")) as source:
        plan = json.load(source)
    accesses = plan["accesses"]
    logged = []
    if os.path.exists(log_path):
        with open(log_path) as log:
            logged = [[int(v) if n != 1 else v for n, v in enumerate(line.split())]
                      for line in log if line.strip()]
    # accesses that a reset cut, with whether each completed as rst_n fell
    cut = [line[4] for line in logged if line[1] == "C"]
    logged = [line for line in logged if line[1] != "C"]
    errors = []
    if len(logged) != len(accesses):
        errors.append("the log holds %d accesses of %d" % (len(logged), len(accesses)))
    for n, (entry, line) in enumerate(zip(accesses, logged)):
        if entry[:3] != line[:3]:
            errors.append("log line %d is %s, planned %s" % (n, line[:3], entry[:3]))
            break

    # irq follows IRQ_STATUS and IRQ_ENABLE at every read of IRQ_STATUS
    resets = []
    reset_file = os.path.join(directory, "reset.txt")
    if os.path.exists(reset_file):
        with open(reset_file) as lines:
            resets = sorted(int(line.split()[0]) for line in lines
                            if line.strip() and not line.startswith("#"))
    enable = 0
    pins = 0
    for sample, kind, addr, data, error, pin in logged:
        while resets and sample >= resets[0]:
            resets.pop(0)
            enable = 0
        if kind == "W" and addr == reg("IRQ_ENABLE") and not error:
            enable = data
        if kind in "RL" and addr == reg("IRQ_STATUS") and not error:
            pins += 1
            if pin != int((data & enable) != 0):
                errors.append("before sample %d irq is %d with IRQ_STATUS 0x%x and IRQ_ENABLE "
                              "0x%x" % (sample, pin, data, enable))

    # rules on logged values
    values = [line[3] for line in logged]
    for rule in plan["rules"]:
        kind = rule["kind"]
        reads = rule["reads"] if "reads" in rule else [rule["read"]]
        if any(n >= len(values) for n in reads):
            errors.append("rule %s names an access the log lacks" % kind)
            continue
        got = [values[n] for n in reads]
        where = "before sample %d" % accesses[reads[0]][0] if reads else "(no access)"
        if kind == "sum" and sum(got) != rule["value"]:
            errors.append("%s: accepted and lost samples %s add up to %d, %d were presented"
                          % (where, got, sum(got), rule["value"]))
        elif kind == "masked" and got[0] & rule["mask"] != rule["value"]:
            errors.append("%s: 0x%x under mask 0x%x, expected 0x%x"
                          % (where, got[0], rule["mask"], rule["value"]))
        elif kind == "nonzero" and got[0] == 0:
            errors.append("%s: address 0x%x reads 0" % (where, accesses[reads[0]][2]))
        elif kind == "one_of" and got[0] not in rule["values"]:
            errors.append("%s: address 0x%x reads %d, expected one of %s"
                          % (where, accesses[reads[0]][2], got[0], rule["values"]))
        elif kind == "offset" and got[1] - got[0] != rule["value"]:
            errors.append("%s: addresses 0x%x and 0x%x read %d and %d, expected a difference "
                          "of %d" % (where, accesses[reads[0]][2], accesses[reads[1]][2],
                                     got[0], got[1], rule["value"]))
        elif kind == "cut" and rule["cut"] >= len(cut):
            errors.append("%s: the log holds %d cut accesses, the rule names number %d"
                          % (where, len(cut), rule["cut"]))
        elif kind == "cut" and got[0] != rule["values"][cut[rule["cut"]]]:
            errors.append("%s: address 0x%x reads 0x%x, expected 0x%x after a cut access that %s"
                          % (where, accesses[reads[0]][2], got[0],
                             rule["values"][cut[rule["cut"]]],
                             "completed" if cut[rule["cut"]] else "did not complete"))
        elif kind == "pin" and logged[reads[0]][5] != rule["value"]:
            errors.append("%s: irq is %d, the case was built for %d"
                          % (where, logged[reads[0]][5], rule["value"]))
    for line in errors[:20]:
        print("ERROR: %s" % line)
    print("%d accesses logged, %d irq pin checks, %d rules" % (len(logged), pins,
                                                               len(plan["rules"])))
    if errors:
        print("CHECK FAILED with %d errors" % len(errors))
        return 1
    print("CHECK PASSED")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the counter and interrupt cases, or "
                                                 "check a harness log against a case's plan.")
    parser.add_argument("--out", help="one subfolder per case and build")
    parser.add_argument("--case", help="one case; every case when omitted")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--check", metavar="DIR", help="case folder of a finished run")
    parser.add_argument("--log", help="the harness log of that run")
    args = parser.parse_args(argv)
    if args.check:
        return check(args.check, args.log or "")
    if not args.out:
        parser.error("--out is needed to write cases")
    names = [args.case] if args.case else list(CASES)
    for name in names:
        if name not in CASES:
            parser.error("unknown case %r, choose from %s" % (name, ", ".join(CASES)))
        generate(name, args.out, args.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
