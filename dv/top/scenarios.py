import argparse
import copy
import dataclasses
import math
import os
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from rdm_model import tx  # noqa: E402
from rdm_model.channel import DeepFade, Fading  # noqa: E402
from rdm_model.fixed import channel_rx, shadow  # noqa: E402
from rdm_model.fixed.frm import CAUSE_NAMES, LOST, NO_POSTAMBLE, NORMAL, TRUNCATED  # noqa: E402
from rdm_model.fixed.vectors import (BANK_TAPS, BUILDS, CHANNEL_BASE, COMMAND,  # noqa: E402
                                     COMMIT_BIT, Scenario, coef_address, coefficient_banks,
                                     write_top)

POOL_PAGES = {"large": 512, "small": 128}
BAND_EDGE = 307200.0

# GLOBAL REGISTERS
IRQ_STATUS = 0x08
RATE_USED = 0x18
PAGES_USED = 0x1C
DROP_COUNT = 0x20
OVERRUN_COUNT = 0x24
APPLY_BUSY_LO = 0x28
APPLY_BUSY_HI = 0x2C
APPLY_DONE = 1 << 0
COMMIT_REFUSED = 1 << 1

# A sink that is ready half the time and stalls 12,000 of every 65,536 cycles still accepts
# one word per 4 cycles over any 32,768-cycle window, so no burst may be dropped.
LIVE_STALLS = "+stall_every=65536 +stall_length=12000"


class ScenarioError(Exception):
    pass


class Run:
    """One case folder: a scenario, extra host accesses and what the model must predict."""

    def __init__(self, folder, scenario, expect=None, extra=None, refused_commands=0, load=None):
        self.folder = folder
        self.scenario = scenario
        self.load = load or scenario      # the scenario whose channels set the sample spacing
        self.expect = expect
        self.extra = extra or []          # (sample, "W" or "R", addr, data, pslverr or None)
        self.refused_commands = refused_commands


@dataclasses.dataclass
class Case:
    builder: object
    builds: tuple
    tier: str                 # ci or long
    options: str = ""


BANKS = coefficient_banks()


# HELPERS

def case_rng(seed, name, attempt=0):
    return np.random.default_rng([seed, zlib.crc32(name.encode()), attempt])


def sps(rate):
    return tx.samples_per_symbol(rate)


def frequency_plan(rates, spacing=2.5):
    """Centres of channels in the given order, packed at the spacing times the larger rate."""
    centres = [0.0]
    for left, right in zip(rates, rates[1:]):
        centres.append(centres[-1] + spacing * max(left, right))
    middle = (centres[0] + centres[-1]) / 2.0
    centres = [c - middle for c in centres]
    edge = max(abs(c) + r for c, r in zip(centres, rates))
    if edge > BAND_EDGE:
        raise ScenarioError("channel plan reaches %.0f Hz" % edge)
    return centres


def freeze(scenario):
    """Synthesize once, so that every run of the scenario sees the same samples."""
    samples = scenario.synthesize()
    scenario.synthesize = lambda: samples
    scenario.samples = samples
    return samples


def commands_of(scenario, ch):
    return [(n_c, kind, fields) for n_c, kind, fields in scenario.commands.get(ch, [])]


def model_run(scenario, ch, until=None, trace=False):
    samples = scenario.samples if until is None else scenario.samples[:until]
    return channel_rx.run(samples, commands_of(scenario, ch), BANKS, channel=ch, trace=trace)


def try_command(scenario, ch, n_c, kind, cs, horizon=3000):
    """Add a command if the model accepts it and its outcome does not depend on latency."""
    scenario.command(ch, n_c, kind, cs)
    try:
        result = model_run(scenario, ch, until=min(n_c + horizon, len(scenario.samples)))
        accepted = not result.refused
    except channel_rx.TimingDependent:
        accepted = False
    if not accepted:
        scenario.commands[ch].pop()
    return accepted


def symbol_stamps(result):
    return [soft.stamp for _, soft in result.symbols]


def block_end_stamp(result, burst, block, rows, cols):
    """Stamp of the symbol that completes a block of a burst in a traced run."""
    stamps = symbol_stamps(result)
    first = stamps.index(result.open_stamps[burst])
    return stamps[first + block * rows * cols]


def variant(cs, **changes):
    return dataclasses.replace(cs, **changes)


def payload_bits(words):
    count = words[0][0] & 0xFFFF
    bits = []
    for data, _, _ in words[1:]:
        bits.extend((data >> n) & 1 for n in range(32))
    return np.array(bits[:count], dtype=np.uint8)


# INTENT CHECKS
# These check that the model predicts what a scenario was built to exercise, not the design.

def expect_causes(results, wanted):
    for ch, causes in wanted.items():
        got = results[ch].causes
        if got != causes:
            raise ScenarioError("channel %d ends %s, built for %s" % (
                ch, [CAUSE_NAMES[c] for c in got], [CAUSE_NAMES[c] for c in causes]))


def expect_payload(results, scenario, ch, pairs):
    """pairs: (delivered burst, transmitted burst, blocks kept or None for all)."""
    for delivered, sent, blocks in pairs:
        bits = payload_bits(results[ch].bursts[delivered])
        made = scenario.channels[ch].bursts[sent].burst
        keep = made.bits if blocks is None else made.bits[:blocks * made.format.bits_per_block]
        if not np.array_equal(bits, keep):
            raise ScenarioError("channel %d burst %d does not carry transmitted burst %d"
                                % (ch, delivered, sent))


def expect_all_normal(scenario, results, channels=None):
    for ch in channels if channels is not None else scenario.channels:
        placed = len(scenario.channels[ch].bursts)
        expect_causes(results, {ch: [NORMAL] * placed})
        expect_payload(results, scenario, ch, [(n, n, None) for n in range(placed)])


# ONE CHANNEL AT EACH RATE

def shaped_bursts(rng, rate, ch, shapes, level_dbfs=-18.0, fading_last=False):
    """One channel, one set per shape committed before its bursts.

    shapes: (rows, cols, postamble length, window, MAX_BLOCKS, blocks sent, bursts).
    """
    scenario = Scenario(rng)
    hertz = float(rng.uniform(-120e3, 120e3))
    n_c = 0
    start = 1000 + 10 * sps(rate)
    for index, (rows, cols, post_len, window, max_blocks, blocks, count) in enumerate(shapes):
        cs = scenario.channel_set(ch, rate, hertz, level_dbfs, rows=rows, cols=cols,
                                  post_len=post_len, post_win=window, max_blocks=max_blocks,
                                  sync_len=int(rng.choice([12, 16, 24, 32])))
        scenario.command(ch, n_c, "COMMIT", cs)
        for burst in range(count):
            fading = Fading(rate) if fading_last and index == len(shapes) - 1 else None
            end = scenario.burst(ch, cs, start, blocks=blocks, fading=fading,
                                 offset_hz=float(rng.uniform(-rate / 10.0, rate / 10.0)))
            start = end + 1500 + int(rng.integers(0, 1000))
        n_c = start
        start = n_c + 600 + 10 * sps(rate)
    freeze(scenario)
    return [Run("", scenario, expect=lambda results: expect_all_normal(scenario, results))]


def single_9600(rng):
    return shaped_bursts(rng, 9600, 1, [(4, 4, 12, 4, 3, 3, 2), (4, 9, 32, 4, 2, 2, 1),
                                        (16, 16, 16, 2, 1, 1, 1)], fading_last=True)


def single_4800(rng):
    return shaped_bursts(rng, 4800, 3, [(16, 1, 12, 4, 4, 3, 1), (8, 8, 16, 2, 2, 2, 1),
                                        (1, 16, 8, 3, 2, 2, 1)], fading_last=True)


def single_2400(rng):
    return shaped_bursts(rng, 2400, 7, [(4, 4, 12, 4, 2, 1, 1), (2, 8, 8, 0, 3, 2, 1)])


def shapes_long(rng):
    """Largest blocks at every rate on three channels at once."""
    scenario = Scenario(rng)
    layout = ((1, 2400, -60000.0, [(16, 16, 32, 4, 2, 2), (1, 16, 12, 4, 4, 3)]),
              (3, 4800, 0.0, [(16, 16, 32, 4, 3, 2), (16, 1, 12, 4, 2, 2)]),
              (6, 9600, 60000.0, [(16, 16, 32, 4, 3, 3), (15, 16, 8, 1, 3, 3),
                                  (2, 8, 16, 0, 5, 4)]))
    for ch, rate, hertz, shapes in layout:
        n_c = 0
        start = 1000 + 3000 * ch
        for rows, cols, post_len, window, max_blocks, blocks in shapes:
            cs = scenario.channel_set(ch, rate, hertz, -20.0, rows=rows, cols=cols,
                                      post_len=post_len, post_win=window, max_blocks=max_blocks,
                                      sync_len=32)
            scenario.command(ch, n_c, "COMMIT", cs)
            end = scenario.burst(ch, cs, start, blocks=blocks,
                                 offset_hz=float(rng.uniform(-rate / 8.5, rate / 8.5)))
            n_c = end + 1500
            start = n_c + 600 + 10 * sps(rate)
    freeze(scenario)
    return [Run("", scenario, expect=lambda results: expect_all_normal(scenario, results))]


# MANY CHANNELS

def many_channels(rng, rates, levels, bursts_per_channel, shape_of, spread, ebn0_db=25.0):
    """Every channel committed on sample 0, so all restart on the same sample."""
    scenario = Scenario(rng, ebn0_db=ebn0_db)
    centres = frequency_plan(rates)
    for ch, (rate, hertz, level) in enumerate(zip(rates, centres, levels)):
        rows, cols, blocks = shape_of(rate)
        window = min(int(rng.integers(0, 5)), rows * cols - 16)
        cs = scenario.channel_set(ch, rate, hertz, level, rows=rows, cols=cols,
                                  max_blocks=blocks + 1, post_win=window)
        scenario.command(ch, 0, "COMMIT", cs)
        start = 1000 + 10 * sps(rate) + int(rng.integers(0, spread))
        for _ in range(bursts_per_channel):
            end = scenario.burst(ch, cs, start, blocks=blocks,
                                 offset_hz=float(rng.uniform(-rate / 10.0, rate / 10.0)))
            start = end + 1500 + int(rng.integers(0, spread))
    freeze(scenario)
    return [Run("", scenario, expect=lambda results: expect_all_normal(scenario, results))]


def full_small(rng):
    """Sixteen rate units on eight channels, a weak channel beside one 20 dB stronger."""
    rates = [9600, 9600, 4800, 4800, 2400, 2400, 2400, 2400]
    levels = [-38.0, -18.0, -28.0, -28.0, -28.0, -28.0, -28.0, -28.0]
    shapes = {9600: (8, 8, 2), 4800: (4, 8, 2), 2400: (4, 4, 1)}
    return many_channels(rng, rates, levels, 2, shapes.get, 6000)


def full_large(rng):
    """Forty-eight channels at 4,800 sym/s, the whole rate budget of the large build."""
    return many_channels(rng, [4800] * 48, [-33.0] * 48, 2, lambda rate: (8, 8, 1), 12000)


def aligned_2400_large(rng):
    """Forty-eight channels at 2,400 sym/s restarted on one sample, so every channel's
    256-tap output falls in the same sweep."""
    return many_channels(rng, [2400] * 48, [-33.0] * 48, 1, lambda rate: (4, 4, 1), 12000)


def mixed_large(rng):
    """Sixteen channels at 9,600, eight at 4,800 and sixteen at 2,400 sym/s."""
    rates = [9600] * 16 + [4800] * 8 + [2400] * 16
    levels = [-32.0 + float(rng.uniform(-4, 4)) for _ in rates]
    levels[0] = -32.0
    shapes = {9600: (8, 8, 2), 4800: (8, 4, 2), 2400: (4, 4, 1)}
    return many_channels(rng, rates, levels, 2, shapes.get, 8000)


# RECONFIGURATION

def live_change(rng):
    """Live frequency and rate changes, disable and enable, a late first enable."""
    scenario = Scenario(rng, ebn0_db=14.0)
    centres = frequency_plan([9600, 9600, 9600])

    # frequency changes on an enabled channel
    f0 = centres[0]
    a = scenario.channel_set(0, 9600, f0, -20.0)
    scenario.command(0, 0, "COMMIT", a)
    end = scenario.burst(0, a, 1500, blocks=2)
    for move in (2000.0, -1000.0):
        moved = variant(a, freq_word=tx.word_from_frequency(f0 + move))
        n_c = end + 1500
        scenario.command(0, n_c, "COMMIT", moved)
        end = scenario.burst(0, moved, n_c + 1400, blocks=2, offset_hz=move)

    # disable, commit while disabled, enable at another frequency
    f1 = centres[1]
    b = scenario.channel_set(1, 9600, f1, -20.0, rows=4, cols=16, max_blocks=2)
    scenario.command(1, 0, "COMMIT", b)
    end = scenario.burst(1, b, 2500, blocks=2)
    off = variant(b, enable=False)
    scenario.command(1, end + 1000, "COMMIT", off)
    off_moved = variant(off, freq_word=tx.word_from_frequency(f1 + 500))
    scenario.command(1, end + 4000, "COMMIT", off_moved)
    retuned = variant(b, freq_word=tx.word_from_frequency(f1 - 1500))
    scenario.command(1, end + 6000, "COMMIT", retuned)
    scenario.burst(1, retuned, end + 7000, blocks=1, offset_hz=-1500.0)

    # first enable well after reset, then a rate change on the live channel
    f2 = centres[2]
    c = scenario.channel_set(2, 4800, f2, -20.0)
    scenario.command(2, 9000, "COMMIT", c)
    end = scenario.burst(2, c, 10500, blocks=1)
    faster = variant(c, symbol_rate=9600, bank=shadow.RATE_CODE[9600])
    scenario.command(2, end + 1200, "COMMIT", faster)
    scenario.burst(2, faster, end + 3000, blocks=2)

    freeze(scenario)

    def expect(results):
        expect_all_normal(scenario, results)
        if len(results[1].injections) != 4 or results[1].injections[2][1]["ENABLE"]:
            raise ScenarioError("channel 1 did not go through disable and enable")
        if len(results[0].parks) != 2 or len(results[2].parks) != 1:
            raise ScenarioError("live changes did not park")

    return [Run("", scenario, expect=expect)]


def flush_end(rng):
    """Flushes in a burst and in WAIT_IDLE, a missing postamble, a lost burst, a long fade."""
    scenario = Scenario(rng, ebn0_db=25.0)
    centres = frequency_plan([9600, 9600, 4800, 9600])

    # flush after two of four blocks, and just after a 16 x 16 block
    a = scenario.channel_set(0, 9600, centres[0], -20.0, rows=8, cols=8, max_blocks=4)
    scenario.command(0, 0, "COMMIT", a)
    end_a = scenario.burst(0, a, 1500, blocks=4)
    scenario.burst(0, a, end_a + 4000, blocks=1)
    b = scenario.channel_set(1, 9600, centres[1], -20.0, rows=16, cols=16, max_blocks=2)
    scenario.command(1, 0, "COMMIT", b)
    end_b = scenario.burst(1, b, 2000, blocks=2)
    scenario.burst(1, b, end_b + 4000, blocks=2)

    # commit inside a burst, then a flush that replaces it in WAIT_IDLE
    c = scenario.channel_set(2, 4800, centres[2], -20.0, rows=8, cols=8, max_blocks=3)
    c2 = variant(c, rows=4, cols=8)
    scenario.command(2, 0, "COMMIT", c)
    end_c = scenario.burst(2, c, 1200, blocks=3)
    scenario.burst(2, c2, end_c + 4000, blocks=2)

    # missing postamble, a lost burst, then a 30 dB fade of 100 symbols inside a burst
    d = scenario.channel_set(3, 9600, centres[3], -20.0, rows=8, cols=8, max_blocks=2,
                             fade_limit=24)
    wrong_post = variant(d, postamble=tx.random_word(rng, 16))
    scenario.command(3, 0, "COMMIT", d)
    end_d = scenario.burst(3, wrong_post, 1500, blocks=3)
    end_d = scenario.burst(3, d, end_d + 3000, blocks=2, deep_fades=[DeepFade(80, 60, 30.0)])
    patient = variant(d, fade_limit=200, rows=16, cols=16)
    scenario.command(3, end_d + 1500, "COMMIT", patient)
    scenario.burst(3, patient, end_d + 4000, blocks=1, deep_fades=[DeepFade(100, 100, 30.0)])

    freeze(scenario)

    # flush stamps from traced runs
    traced = model_run(scenario, 0, trace=True)
    flush_a = block_end_stamp(traced, 0, 2, 8, 8) + 2
    scenario.command(0, flush_a, "FLUSH", a)
    # A block's decoder job runs some hundred cycles past its last symbol. The second flush
    # comes 6 samples late so that it meets the traceback at the spacing of either build.
    traced = model_run(scenario, 1, trace=True)
    scenario.command(1, block_end_stamp(traced, 0, 1, 16, 16) + 1, "FLUSH", b)
    traced = model_run(scenario, 1, trace=True)
    scenario.command(1, block_end_stamp(traced, 1, 1, 16, 16) + 6, "FLUSH", b)
    traced = model_run(scenario, 2, trace=True)
    inside = block_end_stamp(traced, 0, 1, 8, 8) + 200
    scenario.command(2, inside, "COMMIT", c2)
    scenario.command(2, inside + 1000, "FLUSH", variant(c, rows=16, cols=16))

    def expect(results):
        expect_causes(results, {0: [TRUNCATED, NORMAL], 1: [TRUNCATED, TRUNCATED],
                                2: [TRUNCATED, NORMAL], 3: [NO_POSTAMBLE, LOST, NORMAL]})
        expect_payload(results, scenario, 0, [(0, 0, 2), (1, 1, None)])
        expect_payload(results, scenario, 1, [(0, 0, 1), (1, 1, 1)])
        expect_payload(results, scenario, 2, [(0, 0, 1), (1, 1, None)])
        if results[2].parks or len(results[2].injections) != 2:
            raise ScenarioError("the flush on channel 2 did not replace its commit")
        if not any(user & (1 << 9) for _, user, _ in results[3].bursts[2]):
            raise ScenarioError("the long fade left no fade tag")

    return [Run("", scenario, expect=expect)]


# ISOLATION

def coefficient_traffic(rng, first, last, locked_banks, count):
    """Writes to free banks with read-back, and refused writes to locked banks."""
    accesses = []
    for sample in sorted(int(s) for s in rng.integers(first, last, count)):
        bank = int(rng.integers(4, 8))
        tap = int(rng.integers(0, BANK_TAPS))
        value = int(rng.integers(-(1 << 17), 1 << 17))
        address = coef_address(bank, tap)
        accesses.append((sample, "W", address, value & 0xFFFFFFFF, 0))
        accesses.append((sample, "R", address, value & 0xFFFFFFFF, 0))
        bank = int(rng.choice(locked_banks))
        tap = int(rng.integers(0, len(BANKS[bank])))
        address = coef_address(bank, tap)
        accesses.append((sample, "W", address, (int(BANKS[bank][tap]) ^ 0x155) & 0x3FFFF, 1))
        accesses.append((sample, "R", address, int(BANKS[bank][tap]) & 0xFFFFFFFF, 0))
    return accesses


def refused_commit(ch, sample, cs):
    """An inconsistent set (R x C shorter than postamble and window) and its refused COMMIT."""
    fields = shadow.from_channel_set(variant(cs, rows=4, cols=4, postamble=tuple([1] * 16),
                                             post_win=4))
    base = CHANNEL_BASE + 0x80 * ch
    accesses = [(sample, "W", base + 4 * n, word, None)
                for n, word in enumerate(shadow.to_words(fields))]
    accesses.append((sample, "W", COMMAND, ch | COMMIT_BIT, 1))
    return accesses


def idle_sample(rng, scenario, ch, first, last):
    """A sample at which the channel's apply state is IDLE with a wide margin either side."""
    result = model_run(scenario, ch)
    busy = []
    for n_c in result.accepted:
        later = [n_i for n_i, _, _ in result.injections if n_i >= n_c]
        busy.append((n_c - 200, (later[0] if later else last) + channel_rx.RETIRE_MARGIN + 100))
    for _ in range(200):
        sample = int(rng.integers(first, last))
        if all(not low <= sample <= high for low, high in busy):
            return sample
    raise ScenarioError("channel %d is never idle long enough" % ch)


def random_activity(rng, scenario, ch, home, centre, level_dbfs, start, stop):
    """Random commits, flushes, enables, disables, retunes and rate changes on one channel.

    Rates never go above the home rate and retunes stay within 1/24 of it, so the channel
    plan stays legal. A flush writes the home set or a retune of it. In WAIT_IDLE those writes
    are refused and the flush applies the set its commit froze.
    """
    rates = [r for r in (2400, 4800, 9600) if r <= home.symbol_rate]
    t = start
    while t < stop:
        kind = rng.choice(["home", "retune", "rate", "disable", "flush"], p=[.25, .2, .2, .15, .2])
        if kind == "rate":
            rate = int(rng.choice(rates))
            cs = scenario.channel_set(ch, rate, centre, level_dbfs, rows=4, cols=8, fade_limit=40)
        elif kind == "retune":
            move = float(rng.uniform(-home.symbol_rate / 24.0, home.symbol_rate / 24.0))
            cs = variant(home, freq_word=tx.word_from_frequency(centre + move))
        elif kind == "disable":
            cs = variant(home, enable=False)
        elif kind == "flush":
            move = float(rng.uniform(-home.symbol_rate / 24.0, home.symbol_rate / 24.0))
            cs = variant(home, freq_word=tx.word_from_frequency(centre + move))
        else:
            cs = home
        command = "FLUSH" if kind == "flush" else "COMMIT"
        if try_command(scenario, ch, t, command, cs):
            t += int(rng.integers(2500, 6000))
        else:
            t += int(rng.integers(300, 1200))


def isolation(rng, watched, active, level_dbfs, coefficient_writes):
    """Watched traffic alone, and the same samples with host activity on the other channels.

    watched and active: channel to rate. The first watched channel gets a commit that lands
    inside the sync word of its second burst, in both runs.
    """
    channels = sorted(set(watched) | set(active))
    rates = [watched[ch] if ch in watched else active[ch] for ch in channels]
    plan = dict(zip(channels, frequency_plan(rates, spacing=2.6)))
    quiet = Scenario(rng)
    first = min(watched)

    # watched traffic
    sets = {}
    for ch, rate in sorted(watched.items()):
        blocks = 1 if rate == 2400 else 2
        cs = quiet.channel_set(ch, rate, plan[ch], level_dbfs, max_blocks=3,
                               rows=int(rng.choice([4, 8])), cols=8)
        sets[ch] = cs
        quiet.command(ch, 0, "COMMIT", cs)
        start = 1000 + 10 * sps(rate) + int(rng.integers(0, 4000))
        count = 3 if ch == first else {9600: 3, 4800: 2, 2400: 1}[rate]
        for n in range(count):
            shape = variant(cs, rows=16, cols=4) if ch == first and n == 2 else cs
            end = quiet.burst(ch, shape, start, blocks=blocks,
                              offset_hz=float(rng.uniform(-rate / 10.0, rate / 10.0)))
            start = end + 2500 + int(rng.integers(0, 2000))
    watched_end = quiet.last_sample

    # bursts on the active channels, present in both runs
    homes = {}
    for ch, rate in sorted(active.items()):
        homes[ch] = quiet.channel_set(ch, rate, plan[ch], level_dbfs, rows=4, cols=8,
                                      max_blocks=2, fade_limit=40)
        blocks = 1 if rate == 2400 else 2
        start = 1000 + 10 * sps(rate) + int(rng.integers(0, 3000))
        while start + (60 + 32 * blocks) * sps(rate) < watched_end:
            end = quiet.burst(ch, homes[ch], start, blocks=blocks)
            start = end + 2000 + int(rng.integers(0, 4000))
    freeze(quiet)

    # commit inside the second sync word of the first watched channel, to the later shape
    traced = model_run(quiet, first, trace=True)
    if len(traced.open_stamps) < 2:
        raise ScenarioError("channel %d found too few bursts" % first)
    inside = traced.open_stamps[1] - (len(sets[first].sync) // 2) * sps(watched[first])
    quiet.command(first, inside, "COMMIT", variant(sets[first], rows=16, cols=4))

    busy = copy.copy(quiet)
    busy.commands = {ch: list(lst) for ch, lst in quiet.commands.items()}

    # host activity: a flush inside a burst on one channel, random commands on every one
    stop = watched_end - 2500
    scripted = min(active)
    home = homes[scripted]
    busy.command(scripted, 0, "COMMIT", home)
    traced = model_run(busy, scripted, trace=True)
    if not traced.open_stamps:
        raise ScenarioError("channel %d found none of its bursts" % scripted)
    middle = traced.open_stamps[0] + 40 * sps(home.symbol_rate)
    retuned = variant(home, freq_word=tx.word_from_frequency(plan[scripted] + 300))
    if not try_command(busy, scripted, middle, "FLUSH", retuned):
        raise ScenarioError("flush inside a burst of channel %d was not taken" % scripted)
    random_activity(rng, busy, scripted, home, plan[scripted], level_dbfs, middle + 2000, stop)
    for ch in sorted(active):
        if ch != scripted:
            random_activity(rng, busy, ch, homes[ch], plan[ch], level_dbfs,
                            int(rng.integers(0, 1500)), stop)

    extra = []
    if coefficient_writes:
        locked = sorted({sets[ch].bank for ch in watched})
        extra += coefficient_traffic(rng, 1000, stop, locked, coefficient_writes)
    refusals = sorted(active)[:2]
    for ch in refusals:
        extra += refused_commit(ch, idle_sample(rng, busy, ch, 1000, stop), homes[ch])

    def expect_quiet(results):
        expect_all_normal(quiet, results, channels=list(watched))
        if results[first].parks[0] <= results[first].close_stamps[1]:
            raise ScenarioError("the commit inside the sync word parked before the burst closed")
        for ch in active:
            if results[ch].bursts:
                raise ScenarioError("idle channel %d delivered a burst" % ch)

    def expect_busy(results):
        if TRUNCATED not in results[scripted].causes:
            raise ScenarioError("the flush on channel %d truncated nothing" % scripted)

    return [Run("quiet", quiet, expect=expect_quiet, load=busy),
            Run("busy", busy, expect=expect_busy, extra=extra, refused_commands=len(refusals))]


def isolation_small(rng):
    return isolation(rng, {0: 9600, 2: 4800, 5: 2400},
                     {1: 9600, 3: 4800, 4: 2400, 6: 2400, 7: 2400}, -24.0, 6)


def isolation_large(rng):
    watched = {0: 9600, 13: 4800, 30: 2400, 47: 9600}
    active = {ch: (9600, 4800, 2400)[ch % 3] for ch in range(1, 47, 2) if ch not in watched}
    return isolation(rng, watched, active, -34.0, 12)


CASES = {
    "single_9600": Case(single_9600, ("large", "small"), "ci"),
    "single_4800": Case(single_4800, ("large", "small"), "ci"),
    "single_2400": Case(single_2400, ("large", "small"), "ci"),
    "live_change": Case(live_change, ("large", "small"), "ci"),
    "flush_end": Case(flush_end, ("large", "small"), "ci"),
    "isolation": Case(isolation_small, ("large", "small"), "ci"),
    "full_small": Case(full_small, ("large", "small"), "ci", LIVE_STALLS),
    "shapes_long": Case(shapes_long, ("large", "small"), "long"),
    "full_large": Case(full_large, ("large",), "long"),
    "aligned_2400_large": Case(aligned_2400_large, ("large",), "long"),
    "mixed_large": Case(mixed_large, ("large",), "long", LIVE_STALLS),
    "isolation_large": Case(isolation_large, ("large",), "long"),
}


# OUTPUT

def read_accesses(path):
    accesses = []
    with open(path) as lines:
        for line in lines:
            if line.startswith("#") or not line.strip():
                continue
            sample, kind, address, data = line.split()[:4]
            accesses.append((int(sample), kind, int(address), int(data), None))
    return accesses


def usage(scenario):
    """Channels in the sweep, rate units and pages, each channel charged its largest set."""
    channels = sorted(scenario.commands)
    units = pages = 0
    for ch in channels:
        sets = [fields for _, _, fields in scenario.commands[ch]]
        units += max(shadow.units(f) for f in sets)
        pages += max(shadow.quota(f) for f in sets)
    return channels, units, pages


def spacing(scenario, build):
    num_ch, budget = BUILDS[build]
    channels, units, pages = usage(scenario)
    if channels and channels[-1] >= num_ch:
        raise ScenarioError("channel %d is not in the %s build" % (channels[-1], build))
    if units > budget or pages > POOL_PAGES[build]:
        raise ScenarioError("%d units and %d pages do not fit the %s build" % (units, pages, build))
    return max(len(channels) + 16, math.ceil(100 * units / budget))


def closing_reads(results, run, last):
    active = [r.injections[-1][1] for r in results.values() if r.injections]
    rate_used = sum(shadow.units(f) for f in active)
    pages_used = sum(shadow.quota(f) for f in active)
    status = APPLY_DONE | (COMMIT_REFUSED if run.refused_commands else 0)
    reads = [(RATE_USED, rate_used), (PAGES_USED, pages_used), (DROP_COUNT, 0),
             (OVERRUN_COUNT, 0), (APPLY_BUSY_LO, 0), (APPLY_BUSY_HI, 0), (IRQ_STATUS, status)]
    return [(last, "R", address, value, 0) for address, value in reads]


def write_run(directory, run, case):
    results = write_top(directory, run.scenario, BANKS)
    if run.expect is not None:
        run.expect(results)
    last = len(run.scenario.samples) - 1

    path = os.path.join(directory, "apb.txt")
    accesses = read_accesses(path) + run.extra + closing_reads(results, run, last)
    accesses.sort(key=lambda access: access[0])
    with open(path, "w") as out:
        out.write("# sample W addr data [pslverr], or sample R addr expected [pslverr]\n")
        for sample, kind, address, data, error in accesses:
            fields = [sample, kind, address, data & 0xFFFFFFFF] + ([] if error is None else [error])
            out.write(" ".join(str(f) for f in fields) + "\n")

    for build in case.builds:
        with open(os.path.join(directory, "spacing_%s.txt" % build), "w") as out:
            out.write("%d\n" % spacing(run.load, build))
    with open(os.path.join(directory, "options.txt"), "w") as out:
        out.write(case.options + "\n")
    return results


def summary(name, results):
    parts = []
    for ch in sorted(results):
        causes = "".join("NPLT"[c] for c in results[ch].causes) or "-"
        parts.append("%d:%s" % (ch, causes))
    return "%s %s" % (name, " ".join(parts))


def generate(name, case, out, seed, attempts=4):
    """Build the case, retrying with fresh draws when the model misses the scenario's intent."""
    for attempt in range(attempts):
        try:
            runs = case.builder(case_rng(seed, name, attempt))
            for run in runs:
                folder = name + ("_" + run.folder if run.folder else "")
                results = write_run(os.path.join(out, folder), run, case)
                print(summary(folder, results))
            if len(runs) == 2:
                compare_watched(out, name, runs)
            return
        except (ScenarioError, ValueError) as error:
            print("%s attempt %d: %s" % (name, attempt, error))
    raise SystemExit("%s: no draw met the scenario's intent" % name)


def compare_watched(out, name, runs):
    """Every channel that has the same commands in both runs has the same expected bursts.

    The channels are listed in watched.txt of both runs, for the comparison of the two runs'
    delivered bursts.
    """
    quiet, busy = runs
    watched = [ch for ch in sorted(quiet.scenario.commands)
               if quiet.scenario.commands[ch] == busy.scenario.commands.get(ch)]
    for run in runs:
        with open(os.path.join(out, "%s_%s" % (name, run.folder), "watched.txt"), "w") as listing:
            listing.write(" ".join(str(ch) for ch in watched) + "\n")
    for ch in watched:
        files = [os.path.join(out, "%s_%s" % (name, run.folder), "expected_%d.txt" % ch)
                 for run in runs]
        with open(files[0]) as a, open(files[1]) as b:
            if a.read() != b.read():
                raise ScenarioError("channel %d differs between the quiet and busy runs" % ch)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write top-level scenarios for the harness.")
    parser.add_argument("--out", required=True, help="one subfolder per case and run")
    parser.add_argument("--case", help="one case; every case when omitted")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)
    names = [args.case] if args.case else list(CASES)
    for name in names:
        if name not in CASES:
            parser.error("unknown case %r, choose from %s" % (name, ", ".join(CASES)))
        generate(name, CASES[name], args.out, args.seed)


if __name__ == "__main__":
    main()
