import argparse
import heapq
import json
import math
import os
import re
import shutil
import sys
import zlib

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, HERE)

import counters  # noqa: E402
import reconfig  # noqa: E402
import scenarios  # noqa: E402
from rdm_model import config, tx  # noqa: E402
from rdm_model.channel import DeepFade, Fading  # noqa: E402
from rdm_model.fixed import channel_rx, shadow  # noqa: E402
from rdm_model.fixed.channel_rx import IDLE, WAIT_INJECT, TimingDependent  # noqa: E402
from rdm_model.fixed.frm import LOST, NO_POSTAMBLE  # noqa: E402
from rdm_model.fixed.timeline import UNKNOWN, Timeline  # noqa: E402
from rdm_model.fixed.vectors import (BANK_TAPS, BUILDS, CHANNEL_BASE, COEF_BANKS,  # noqa: E402
                                     COMMAND, COMMIT_BIT, FLUSH_BIT, ID_VALUE, Scenario,
                                     coef_address, lowpass_taps, write_lines)
from scenarios import BANKS, ScenarioError, sps, variant  # noqa: E402

# A burst's status word must leave within BOUND_CYCLES of the input sample that closed it,
# and the harness stops DRAIN_CYCLES after the last word once the input has ended.
BOUND_CYCLES = 100000
DRAIN_CYCLES = 20000

# A live sink: TREADY stalls of at most STALL_MAX cycles, one per LIVE_WINDOW at most.
LIVE_WINDOW = 32768
STALL_MAX = 12000
READY_PERCENT = (50, 75, 100)

# An overload stall holds TREADY low far past the live rule, so bursts may be dropped. No
# command is made from RETIRE samples before it until the pool has drained after it.
OVERLOAD_SAMPLES = (20000, 50000)
DROPPED_BIT = 1 << 24

POOL_PAGES = scenarios.POOL_PAGES
RETIRE = channel_rx.RETIRE_MARGIN    # R_APPLY of the specification
SPARE_BANK = 6            # written during traffic, named by no channel
VARIANT_BANK = 7          # a scaled copy of one rate's bank

# REGISTERS
REG = counters.reg
IRQ_STATUS = REG("IRQ_STATUS")
IRQ_ENABLE = REG("IRQ_ENABLE")
RO_GLOBAL = [REG(name) for name in ("ID", "BUILD", "SAMPLE_COUNT", "RATE_USED", "PAGES_USED",
                                    "APPLY_BUSY_LO", "APPLY_BUSY_HI")]
RO_CHANNEL = [REG(name) for name in ("CH_STATE", "CH_RESTART_STAMP", "CH_COMMIT_STAMP",
                                     "CH_PARK_STAMP", "CH_QUOTA")]
COUNTER_REGS = {"BURST_COUNT": REG("CH_BURST_COUNT"), "FALSE_ALARMS": REG("CH_FALSE_ALARMS"),
                "FADE_ONSETS": REG("CH_FADE_ONSETS")}

# Shadow word bits that the datapath ignores. Pattern words are handled by length.
UNNAMED = {0: 0xFFFFFF88, 4: 0x000000F8, 5: 0xFFC0E0E0, 6: 0xFFFFE0C0, 7: 0x0008E0C0}
PATTERN_WORDS = {8: ("SYNC_LEN", 0), 9: ("SYNC_LEN", 16), 10: ("POST_LEN", 0),
                 11: ("POST_LEN", 16)}

PROFILES = {
    "ci": dict(length=(22000, 30000), channels={"small": (3, 5), "large": (4, 6)},
               rates=(0.1, 0.3, 0.6), max_cells=32, max_blocks=2, max_pattern=16, host_gap=2500,
               resets=0.5, overloads=0.0),
    "long": dict(length=(70000, 150000), channels={"small": (3, 8), "large": (4, 12)},
                 rates=(0.25, 0.35, 0.4), max_cells=256, max_blocks=4, max_pattern=32,
                 host_gap=3000, resets=0.35, overloads=0.25),
}

BREAKS = [dict(RATE=3), dict(ROWS=0), dict(ROWS=17), dict(COLS=0), dict(COLS=20),
          dict(ROWS=3, COLS=5), dict(SYNC_LEN=7), dict(SYNC_LEN=33), dict(POST_LEN=40),
          dict(POST_WIN=5), dict(POST_WIN=7), dict(MAX_BLOCKS=0), dict(MAX_BLOCKS=33),
          dict(ACQ_STEP=0), dict(ACQ_STEP=5), dict(N_TRACK=0), dict(N_TRACK=9, N_MAX=8),
          dict(FADE_STEP=0), dict(FADE_LIMIT=0)]


def rng_for(seed, build, stream, attempt=0):
    return np.random.default_rng([seed, zlib.crc32(build.encode()), zlib.crc32(stream.encode()),
                                  attempt])


def bound_samples(spacing):
    return -(-BOUND_CYCLES // spacing) + 1


# CHANNEL PLAN

class Home:
    def __init__(self, ch, cap, centre, level, quota_cap):
        self.ch = ch
        self.cap = cap
        self.centre = centre
        self.level = level
        self.quota_cap = quota_cap
        self.nominal = config.nominal_power(level)


def draw_homes(rng, build, profile):
    num_ch, budget = BUILDS[build]
    low, high = profile["channels"][build]
    count = int(rng.integers(low, high + 1))
    channels = sorted(int(c) for c in rng.choice(num_ch, count, replace=False))
    caps = [int(rng.choice(tx.SYMBOL_RATES, p=profile["rates"])) for _ in channels]
    while sum(shadow.RATE_UNITS[shadow.RATE_CODE[r]] for r in caps) > budget:
        fast = [n for n, r in enumerate(caps) if r > 2400]
        caps[int(rng.choice(fast))] //= 2

    # levels up to 20 dB apart, the strongest and weakest side by side
    top = float(rng.uniform(-26.0, -20.0))
    levels = [top - float(rng.uniform(0.0, 20.0)) for _ in channels]
    order = [int(n) for n in rng.permutation(count)]
    if count > 1:
        # the lowest channel sets the noise, so it is made the weakest
        order.remove(0)
        order.insert(1, 0)
        levels[order[0]] = top
        levels[order[1]] = top - 20.0

    # centres at 2.6 times the larger rate or more, so that retunes of Rs/24 stay legal
    for _ in range(20):
        gaps = [2.6 * max(caps[a], caps[b]) * (1.0 + float(rng.uniform(0.0, 0.6)))
                for a, b in zip(order, order[1:])]
        offsets = np.concatenate([[0.0], np.cumsum(gaps)])
        low_edge = -caps[order[0]]
        high_edge = offsets[-1] + caps[order[-1]]
        room = 2 * scenarios.BAND_EDGE - (high_edge - low_edge) - 4000.0
        if room > 0:
            break
    else:
        raise ScenarioError("the channels do not fit the band")
    shift = -scenarios.BAND_EDGE + 2000.0 - low_edge + float(rng.uniform(0.0, room))
    centres = {order[n]: float(offsets[n] + shift) for n in range(count)}
    quota_cap = min(POOL_PAGES[build] // count, 24)
    return {ch: Home(ch, caps[n], centres[n], levels[n], quota_cap)
            for n, ch in enumerate(channels)}


def bank_contents(rng):
    banks = dict(BANKS)
    for code in range(3):
        banks[code + 3] = np.asarray(lowpass_taps(code), dtype=np.int64)
    variant_code = int(rng.integers(0, 3))
    banks[VARIANT_BANK] = (np.asarray(BANKS[variant_code], dtype=np.int64) * 15) // 16
    return banks, variant_code


def bank_choices(rate_code, variant_code):
    return [rate_code, rate_code + 3] + ([VARIANT_BANK] if rate_code == variant_code else [])


def draw_set(rng, scenario, home, profile, rate=None, bank=None):
    rate = rate or home.cap
    cells = max(16, profile["max_cells"] * rate // 9600)
    for _ in range(1000):
        rows = int(rng.integers(1, 17))
        cols = int(rng.integers(1, 17))
        post_len = int(rng.integers(8, profile["max_pattern"] + 1))
        post_win = int(rng.integers(0, 5))
        if not 16 <= rows * cols <= cells or rows * cols < post_len + post_win:
            continue
        max_blocks = int(rng.integers(1, profile["max_blocks"] + 1))
        words = 1 + -(-max_blocks * (rows * cols - 2) // 16)
        if -(-words // 16) + 1 <= home.quota_cap:
            break
    else:
        raise ScenarioError("no shape fits the quota of channel %d" % home.ch)
    sync_len = int(rng.choice([n for n in (8, 12, 16, 24, 32) if n <= profile["max_pattern"]]))
    return scenario.channel_set(
        home.ch, rate, home.centre, home.level, rows=rows, cols=cols, max_blocks=max_blocks,
        post_len=post_len, post_win=post_win, sync_len=sync_len,
        fade_limit=int(rng.integers(24, 300)), sync_thr=int(rng.integers(10, 14)),
        post_thr=int(rng.integers(9, 13)), bank=shadow.RATE_CODE[rate] if bank is None else bank)


def burst_symbols(cs, blocks):
    return 32 + len(cs.sync) + blocks * cs.rows * cs.cols + len(cs.postamble) + 1


def place_burst(rng, scenario, home, cs, start, limit, longest=False):
    """A burst from start if it ends before limit; returns its end or None."""
    blocks = int(rng.integers(1, cs.max_blocks + 1))
    if longest:
        blocks = cs.max_blocks
    elif rng.random() < 0.1:
        blocks = cs.max_blocks + 1
    if start + burst_symbols(cs, blocks) * sps(cs.symbol_rate) >= limit:
        blocks = 1
        if start + burst_symbols(cs, blocks) * sps(cs.symbol_rate) >= limit:
            return None
    sent = cs
    if rng.random() < 0.1:
        sent = variant(cs, postamble=tx.random_word(rng, len(cs.postamble)))
    fading = Fading(cs.symbol_rate) if rng.random() < 0.25 else None
    fades = []
    if rng.random() < 0.15:
        length = burst_symbols(cs, blocks)
        fades = [DeepFade(int(rng.integers(0, length)), int(rng.integers(10, 150)), 30.0)]
    rate = cs.symbol_rate
    return scenario.burst(home.ch, sent, start, blocks=blocks, fading=fading, deep_fades=fades,
                          offset_hz=float(rng.uniform(-rate / 10.0, rate / 10.0)))


def plan_traffic(rng, scenario, home, total, profile, variant_code, quiet_end, dense=None):
    """Bursts on the air and the sets that the host means to apply for them.

    Returns epochs (sample, ChannelSet, command): a new set between bursts, disabled
    stretches and rate changes. Bursts always use the set of the epoch they fall in. Within
    dense, bursts are as long as the set allows and follow each other closely, so that a
    stalled sink fills the channel's quota.
    """
    def crowded(t):
        return dense is not None and dense[0] <= t <= dense[1]

    def new_set(rate=None):
        if rate is None and rng.random() < 0.7:
            rate = epochs[-1][1].symbol_rate
        rate = rate or int(rng.choice([r for r in tx.SYMBOL_RATES if r <= home.cap]))
        code = shadow.RATE_CODE[rate]
        return draw_set(rng, scenario, home, profile, rate,
                        int(rng.choice(bank_choices(code, variant_code))))

    limit = total - quiet_end
    t = 1 + int(rng.integers(0, 300))
    cs = new_set(home.cap)
    epochs = [(t, cs, "COMMIT")]
    air = t + 600 + 10 * sps(cs.symbol_rate) + int(rng.integers(0, 2000))
    while air < limit:
        if rng.random() < 0.15 and not crowded(air):
            off = variant(cs, enable=False)
            epochs.append((air, off, "COMMIT"))
            if rng.random() < 0.4:
                place_burst(rng, scenario, home, cs, air + 500, limit)
            air += int(rng.integers(2500, 9000))
            if air >= limit:
                break
            cs = new_set() if rng.random() < 0.5 else cs
            epochs.append((air, cs, "COMMIT" if rng.random() < 0.6 else "FLUSH"))
            air += 600 + 10 * sps(cs.symbol_rate) + int(rng.integers(0, 1500))
        for _ in range(int(rng.integers(1, 4))):
            end = place_burst(rng, scenario, home, cs, air, limit, crowded(air))
            if end is None:
                return epochs
            air = end + int(rng.integers(300, 600 if crowded(end) else 2500))
        if rng.random() < 0.5 and not crowded(air):
            cs = new_set()
            epochs.append((air, cs, "COMMIT" if rng.random() < 0.75 else "FLUSH"))
            air += 600 + 10 * sps(cs.symbol_rate) + int(rng.integers(0, 1500))
    return epochs


# HOST OF ONE CHANNEL IN ONE SEGMENT

class Segment:
    def __init__(self, index, first, last, samples, banks):
        self.index = index
        self.first = first
        self.last = last
        self.samples = samples[first:last]
        self.banks = banks
        self.blackout = None

    def dark(self, t):
        return self.blackout is not None and self.blackout[0] <= t <= self.blackout[1]


class Host:
    """The accesses of one channel between two resets, with its shadow store and model run.

    Commands are kept only where the model's handshake gives an outcome that does not
    depend on latency. Shadow writes, commands and their PSLVERR follow the channel's apply
    state at the access, and the store follows the writes that were taken.
    """

    def __init__(self, rng, home, segment, variant_code):
        self.rng = rng
        self.home = home
        self.segment = segment
        self.variant_code = variant_code
        self.store = None              # shadow words as last written, None after reset
        self.intended = None           # fields the host means to have
        self.commands = []             # model commands, segment stamps
        self.accesses = []             # (sample, kind, addr, data, pslverr)
        self.refused = []              # samples of refused COMMANDs
        self.word0 = []                # (sample, word 0) of each write that was taken
        self.claimed = set()
        self.kinds = {}
        self.run(self.commands)

    # MODEL

    def run(self, commands, until=None, trace=False):
        samples = self.segment.samples if until is None else self.segment.samples[:until]
        result = channel_rx.run(samples, commands, self.segment.banks, channel=self.home.ch,
                                trace=trace)
        if until is None:
            self.result = result
            self.timeline = Timeline(commands, result)
            self.traced = None
        return result

    def trace(self):
        if self.traced is None:
            result = self.run(self.commands, trace=True)
            self.traced = result
        return self.traced

    def state(self, t):
        return self.timeline.state(t - self.segment.first)

    # SHADOW WORDS

    def base(self, address):
        return CHANNEL_BASE + 0x80 * self.home.ch + address

    def words_for(self, target, full):
        words = shadow.to_words(target)
        writes = []
        for index, word in enumerate(words):
            named = 0xFFFFFFFF & ~UNNAMED.get(index, 0)
            if index in PATTERN_WORDS:
                length, first = PATTERN_WORDS[index]
                used = max(0, min(16, target[length] - first))
                named = (1 << (2 * used)) - 1
            changed = self.store is None or (self.store[index] & named) != word
            if full or changed or self.rng.random() < 0.08:
                junk = int(self.rng.integers(0, 1 << 32)) & ~named if self.rng.random() < 0.3 else 0
                writes.append((index, (word | junk) & 0xFFFFFFFF))
        order = self.rng.permutation(len(writes))
        return [writes[n] for n in order]

    def model_fields(self, store):
        return shadow.from_words(store)

    def tweak(self, fields):
        rng = self.rng
        home = self.home
        changed = dict(fields)
        for kind in rng.choice(["retune", "thresholds", "timing", "bank", "correlators", "fade"],
                               int(rng.integers(1, 4)), replace=False):
            if kind == "retune":
                move = float(rng.uniform(-home.cap / 24.0, home.cap / 24.0))
                changed["FREQ"] = tx.word_from_frequency(home.centre + move)
            elif kind == "thresholds":
                det = home.nominal / 4.0 * 2.0 ** float(rng.uniform(-1.5, 1.5))
                changed["DET_THR"] = int(det)
                changed["FADE_THR"] = int(det * 2.0 ** float(rng.uniform(-4.0, -0.5)))
            elif kind == "timing":
                changed["ACQ_STEP"] = int(rng.integers(1, 5))
                changed["N_TRACK"] = int(rng.integers(1, 9))
                changed["N_MAX"] = int(rng.integers(changed["N_TRACK"], 256))
                changed["FADE_STEP"] = int(rng.integers(1, 17))
            elif kind == "bank":
                changed["BANK"] = int(rng.choice(bank_choices(changed["RATE"], self.variant_code)))
            elif kind == "correlators":
                changed["SYNC_THR"] = int(rng.integers(9, 15))
                changed["POST_THR"] = int(rng.integers(8, 15))
            else:
                changed["FADE_LIMIT"] = int(rng.integers(16, 400))
        return changed

    # EVENTS

    def free(self, t):
        return not any(s in self.claimed for s in (t - 1, t, t + 1)) and \
            self.segment.first < t < self.segment.last and not self.segment.dark(t)

    def claim(self, t):
        self.claimed.add(t)

    def read_event(self, t):
        if self.store is None or not self.free(t):
            return
        self.claim(t)
        for index in self.rng.choice(12, int(self.rng.integers(1, 4)), replace=False):
            self.accesses.append((t, "R", self.base(4 * int(index)), self.store[int(index)], 0))

    def write_event(self, t, target, command=None, full=False, tag="tweak"):
        """Shadow writes towards target, then an optional COMMAND. Returns None when done, or
        a later sample to try again at, because events must be taken in sample order."""
        first = self.segment.first
        if t >= self.segment.last - 2:
            return None
        if self.segment.dark(t):
            return self.segment.blackout[1] + int(self.rng.integers(1, 600))
        state = self.state(t)
        if state is UNKNOWN or not self.free(t):
            return t + int(self.rng.integers(64, 600))
        taken = state == IDLE
        if self.store is None and not taken:
            return None
        writes = self.words_for(target, full or self.store is None)
        store = list(self.store) if self.store is not None else [0] * 12
        if taken:
            for index, word in writes:
                store[index] = word
        accesses = [(t, "W", self.base(4 * index), word, int(not taken)) for index, word in writes]
        if command is not None:
            bit = COMMIT_BIT if command == "COMMIT" else FLUSH_BIT
            fields = self.model_fields(store)
            outcome = self.outcome(t, state, command, fields)
            if outcome == "shift":
                return t + int(self.rng.integers(64, 600))
            accesses.append((t, "W", COMMAND, self.home.ch | bit, int(outcome != "taken")))
            if outcome == "taken":
                self.commands = self.commands + [(t - first, command, fields)]
                self.run(self.commands)
            else:
                self.refused.append(t)
        self.claim(t)
        self.accesses += accesses
        if taken:
            self.store = store
            self.word0 += [(t, word) for index, word in writes if index == 0]
        self.kinds[tag] = self.kinds.get(tag, 0) + 1
        return None

    def outcome(self, t, state, command, fields):
        """taken, refused, or shift when the model cannot tell."""
        if command == "COMMIT" and state != IDLE or state == WAIT_INJECT:
            return "refused"
        if state == IDLE and shadow.refusal(fields) is not None:
            return "refused"
        trial = self.commands + [(t - self.segment.first, command, fields)]
        try:
            probe = self.run(trial, until=t - self.segment.first + 1)
        except TimingDependent:
            return "shift"
        if probe.refused:
            return "shift"
        return "taken"

    def next_burst(self, t):
        result = self.trace()
        rel = t - self.segment.first
        for n, opened in enumerate(result.open_stamps):
            if opened > rel + 20:
                return n, opened, result.close_stamps[n]
        return None

    def inside_burst(self, t, where):
        """A sample inside the next burst, a few samples after one of its blocks, or next to
        its open or close stamp."""
        found = self.next_burst(t)
        if found is None:
            return None
        n, opened, closed = found
        first = self.segment.first
        if where == "edge":
            return first + int(self.rng.choice([opened, closed])) + int(self.rng.integers(-1, 2))
        if where == "inside":
            return first + int(self.rng.integers(opened + 1, max(opened + 2, closed)))
        active = self.timeline.active(opened)
        if active is UNKNOWN or not active["ENABLE"]:
            return None
        stamps = [soft.stamp for _, soft in self.traced.symbols]
        start = stamps.index(opened)
        cells = active["ROWS"] * active["COLS"]
        ends = [stamps[start + k * cells] for k in range(1, 40)
                if start + k * cells < len(stamps) and stamps[start + k * cells] < closed]
        if not ends:
            return None
        return first + int(self.rng.choice(ends)) + int(self.rng.integers(0, 9))


def host_events(rng, home, segment, epochs, profile, quiet_end, total, gap=1.0, shared=()):
    """Timed host events of one channel in one segment. shared holds (sample, kind) events
    that every channel gets, such as a first commit on one sample."""
    events = []
    first, last = segment.first, segment.last
    before = [e for e in epochs if e[0] <= first]
    aligned = [t for t, kind in shared if kind == "start"]
    if first > 0:
        start = aligned[0] if aligned else first + 1 + int(rng.integers(0, 300))
        cs = before[-1][1] if before else epochs[0][1]
        events.append((start, "set", (cs, "COMMIT")))
    for n, (t, cs, command) in enumerate(epochs):
        if n == 0 and aligned and first == 0:
            t = aligned[0]
        if segment.dark(t):
            t = segment.blackout[1] + int(rng.integers(1, 500))
        if first < t < last:
            events.append((t, "set", (cs, command)))
    end = min(last, total - quiet_end)
    t = min(e[0] for e in events) + 200 if events else end
    while True:
        t += int(rng.exponential(profile["host_gap"] * gap)) + 20
        if t >= end:
            break
        kind = str(rng.choice(["tweak", "write", "read", "illegal", "flush_burst",
                               "flush_traceback", "commit_burst", "commit_edge"],
                              p=[0.28, 0.12, 0.15, 0.1, 0.08, 0.07, 0.12, 0.08]))
        if not segment.dark(t):
            events.append((t, kind, None))
    events += [(t, kind, None) for t, kind in shared
               if kind != "start" and first < t < end and not segment.dark(t)]
    return sorted(events, key=lambda e: e[0])


def drive_host(rng, home, segment, events, variant_code):
    host = Host(rng, home, segment, variant_code)
    queue = [(t, n, kind, data, 0) for n, (t, kind, data) in enumerate(events)]
    heapq.heapify(queue)
    serial = len(queue)
    while queue:
        t, _, kind, data, tries = heapq.heappop(queue)
        retry = None
        if kind == "set":
            cs, command = data
            host.intended = shadow.from_channel_set(cs)
            retry = host.write_event(t, host.intended, command, full=host.store is None,
                                     tag="set")
        elif host.intended is None:
            continue
        elif kind == "read":
            host.read_event(t)
        elif kind == "write":
            host.intended = host.tweak(host.intended)
            retry = host.write_event(t, host.intended, tag="write")
        elif kind == "tweak":
            host.intended = host.tweak(host.intended)
            command = "COMMIT" if rng.random() < 0.8 else "FLUSH"
            kind, data = "placed", (command, "tweak_" + command.lower(), host.intended)
            retry = host.write_event(t, host.intended, command, tag=data[1])
        elif kind == "illegal":
            broken = dict(host.intended, ENABLE=1, **BREAKS[int(rng.integers(len(BREAKS)))])
            if shadow.refusal(broken) is None:
                continue
            command = "FLUSH" if host.state(t) == IDLE and rng.random() < 0.4 else "COMMIT"
            kind, data = "placed", (command, "illegal", broken)
            retry = host.write_event(t, broken, command, tag="illegal")
        elif kind == "flush_all":
            host.intended = host.tweak(host.intended)
            kind, data = "placed", ("FLUSH", "flush_all", host.intended)
            retry = host.write_event(t, host.intended, "FLUSH", tag="flush_all")
        elif kind in ("flush_burst", "flush_traceback", "commit_burst", "commit_edge"):
            where = {"flush_traceback": "traceback", "commit_edge": "edge"}.get(kind, "inside")
            at = host.inside_burst(t, where)
            if at is not None and at < segment.last - 2:
                command = "FLUSH" if kind.startswith("flush") else "COMMIT"
                heapq.heappush(queue, (at, serial, "inside", (command, kind), 5))
                serial += 1
        elif kind == "inside":
            command, tag = data
            host.intended = host.tweak(host.intended)
            retry = host.write_event(t, host.intended, command, tag=tag)
        elif kind == "placed":
            command, tag, target = data
            retry = host.write_event(t, target, command, tag=tag)
        if retry is not None and tries < 5:
            heapq.heappush(queue, (retry, serial, kind, data, tries + 1))
            serial += 1
    host.run(host.commands)
    return host


# SEGMENT-WIDE READS

class RunView:
    """One run's hosts per segment, and what the registers must read."""

    def __init__(self, name, hosts, segments, build, spacing, overload=None):
        self.name = name
        self.overload = overload
        self.hosts = hosts          # segment index -> {ch: Host}
        self.segments = segments
        self.build = build
        self.settle = bound_samples(spacing) + 64
        self.clears = {}            # (segment, counter key) -> [sample]
        self.irq_clears = {}        # segment -> [(sample, mask)]
        self.extra_refused = {}     # segment -> [sample]

    def rel(self, segment, t):
        return t - segment.first

    def burst_spans(self, host):
        result = host.result
        first = host.segment.first
        spans = [(first + o, first + c) for o, c in zip(result.open_stamps, result.close_stamps)]
        if result.open_at_end:
            spans.append((first + (result.close_stamps[-1] if result.close_stamps else 0),
                          1 << 62))
        return spans

    def held_known(self, host, t, limit):
        """Pages held at t: 0 when quiet, None when they may exceed limit."""
        for opened, closed in self.burst_spans(host):
            if opened <= t < closed + self.settle:
                if limit is None:
                    return None
                active = host.timeline.active(opened - host.segment.first)
                if active is UNKNOWN or shadow.quota(active) > limit:
                    return None
                return -1
        return 0

    def charges(self, segment, t, measure, pages=False):
        if pages and self.in_overload(t):
            return UNKNOWN
        total = 0
        for host in self.hosts[segment.index].values():
            value = host.timeline.charge(t - segment.first, measure)
            if value is UNKNOWN:
                return UNKNOWN
            if pages and self.held_known(host, t, value) is None:
                return UNKNOWN
            total += value
        return total

    def busy_bits(self, segment, t):
        bits = 0
        for ch, host in self.hosts[segment.index].items():
            state = host.state(t)
            if state is UNKNOWN:
                return UNKNOWN
            if state != IDLE:
                bits |= 1 << ch
        return bits

    def state_word(self, host, t):
        rel = t - host.segment.first
        state = host.timeline.state(rel)
        active = host.timeline.active(rel)
        if state is UNKNOWN or active is UNKNOWN:
            return UNKNOWN
        return reconfig.state_word(active, state)

    def stamps(self, host, t):
        """RESTART_STAMP, COMMIT_STAMP and PARK_STAMP, or None near their events."""
        rel = t - host.segment.first
        result = host.result
        if host.timeline.active(rel) is UNKNOWN:
            return UNKNOWN
        accepted = [n for n in result.accepted if n < rel - 1]
        if any(abs(n - rel) <= 1 for n in result.accepted):
            return UNKNOWN
        parks = [p for p in result.parks if p + channel_rx.REPORT_MARGIN <= rel]
        if any(p < rel < p + channel_rx.REPORT_MARGIN for p in result.parks):
            return UNKNOWN
        restarts = [n_i + 1 for n_i, _, _ in result.injections if n_i < rel]
        return (restarts[-1] if restarts else 0, accepted[-1] if accepted else 0,
                (parks[-1] & 0xFFFF) if parks else 0)

    def counter_events(self, host, name):
        result = host.result
        first = host.segment.first
        if name == "BURST_COUNT":
            stamps = result.close_stamps
        elif name == "FALSE_ALARMS":
            stamps = [s for s, c in zip(result.close_stamps, result.causes)
                      if c in (NO_POSTAMBLE, LOST)]
        else:
            stamps = result.onset_stamps
        return [first + s for s in stamps]

    def counter_quiet(self, host, name, t):
        return not any(t - self.settle <= s < t for s in self.counter_events(host, name))

    def counter_value(self, segment, host, name, t):
        if name == "BURST_COUNT" and self.after_overload(t):
            return UNKNOWN
        if not self.counter_quiet(host, name, t):
            return UNKNOWN
        clears = self.clears.get((segment.index, host.home.ch, name), [])
        start = max([segment.first] + [s for s in clears if s <= t])
        return sum(1 for s in self.counter_events(host, name) if start <= s < t)

    def after_overload(self, t):
        return self.overload is not None and t >= self.overload[0]

    def in_overload(self, t):
        return self.overload is not None and self.overload[0] <= t <= self.overload[2]

    def quota_word(self, host, t):
        if self.in_overload(t):
            return UNKNOWN
        active = host.timeline.active(t - host.segment.first)
        if active is UNKNOWN or self.held_known(host, t, None) != 0:
            return UNKNOWN
        return shadow.quota(active)

    def irq_value(self, segment, t):
        """IRQ_STATUS before sample t, after the clears made so far."""
        if self.after_overload(t):
            return UNKNOWN
        clears = [c for c in self.irq_clears.get(segment.index, []) if c[0] <= t]
        value = 0
        windows = []
        for host in self.hosts[segment.index].values():
            windows += [(segment.first + a, segment.first + b)
                        for a, b in host.timeline.retire_windows()]
        since = max([segment.first] + [s for s, mask in clears if mask & 1])
        if any(issued >= since and end < t for issued, end in windows):
            value |= 1
        elif any(not (end < since or issued >= t) for issued, end in windows):
            return UNKNOWN
        since = max([segment.first] + [s for s, mask in clears if mask & 2])
        refusals = self.extra_refused.get(segment.index, [])
        for host in self.hosts[segment.index].values():
            refusals = refusals + host.refused
        if any(r in (since, t) for r in refusals):
            return UNKNOWN
        if any(since < r < t for r in refusals):
            value |= 2
        return value


# GLOBAL ACCESSES

def unmapped_address(rng, num_ch):
    kind = int(rng.integers(0, 4))
    if kind == 0:
        return 0x30 + 4 * int(rng.integers(0, (0x1000 - 0x30) // 4))
    if kind == 1:
        end = coef_address(COEF_BANKS, 0)
        return end + 4 * int(rng.integers(0, (CHANNEL_BASE - end) // 4))
    if kind == 2:
        ch = int(rng.integers(0, num_ch))
        offset = int(rng.choice([0x30, 0x34, 0x38, 0x3C] + [0x60 + 4 * n for n in range(8)]))
        return CHANNEL_BASE + 0x80 * ch + offset
    ch = int(rng.integers(num_ch, 128))
    return (CHANNEL_BASE + 0x80 * ch + 4 * int(rng.integers(0, 32))) & 0xFFFC


def global_accesses(rng, views, segments, build, banks, protected, claimed, total):
    """Accesses that both runs make, with the values each run must read.

    Returns {run name: [(sample, kind, addr, data, pslverr)]}. A read whose value depends on a
    latency the specification leaves open, in either run, is left out of both.
    """
    num_ch, budget = BUILDS[build]
    pages = POOL_PAGES[build]
    out = {view.name: [] for view in views}

    def both(t, kind, addr, values, error=0):
        if any(v is UNKNOWN for v in values):
            return False
        for view, value in zip(views, values):
            out[view.name].append((t, kind, addr, value & 0xFFFFFFFF, error))
        return True

    for segment in segments:
        hosts = [view.hosts[segment.index] for view in views]
        channels = sorted(hosts[0])
        points = sorted(set(int(t) for t in rng.integers(segment.first + 60, segment.last - 1,
                                                           max(4, (segment.last - segment.first)
                                                               // 700))))
        finals = [segment.last] if segment.last == total else []

        # R_APPLY: every marker has retired one sample after its bound, so STATE is read there.
        for ch in channels:
            for n_i in hosts[0][ch].timeline.injections:
                t = segment.first + n_i + RETIRE + 1
                if t >= segment.last - 1 or any(s in claimed for s in (t - 1, t, t + 1)):
                    continue
                pair = [h[ch] for h in hosts]
                if both(t, "R", CHANNEL_BASE + 0x80 * ch + REG("CH_STATE"),
                        [view.state_word(host, t) for view, host in zip(views, pair)]):
                    claimed.add(t)

        for t in points + finals:
            if any(s in claimed for s in (t - 1, t, t + 1)):
                continue
            final = t == total
            claimed.add(t)
            kinds = ["id", "samples", "zero", "rate", "pages", "busy", "irq", "irq_clear",
                     "irq_enable", "state", "stamps", "quota", "counter", "clear", "spare",
                     "locked", "coef_read", "unmapped", "read_only", "bad_command",
                     "command_read"]
            picks = kinds if final else list(rng.choice(kinds, int(rng.integers(1, 4)),
                                                        replace=False))
            for kind in picks:
                if kind == "id":
                    both(t, "R", REG("ID"), [ID_VALUE] * 2)
                    both(t, "R", REG("BUILD"), [num_ch | budget << 8 | pages << 16] * 2)
                elif kind == "samples":
                    both(t, "R", REG("SAMPLE_COUNT"), [t - segment.first] * 2)
                elif kind == "zero":
                    if not views[0].after_overload(t):
                        both(t, "R", REG("DROP_COUNT"), [0, 0])
                    both(t, "R", REG("OVERRUN_COUNT"), [0, 0])
                elif kind == "command_read":
                    both(t, "R", COMMAND, [0, 0])
                elif kind == "rate":
                    both(t, "R", REG("RATE_USED"),
                         [view.charges(segment, t, shadow.units) for view in views])
                elif kind == "pages":
                    both(t, "R", REG("PAGES_USED"),
                         [view.charges(segment, t, shadow.quota, pages=True) for view in views])
                elif kind == "busy":
                    values = [view.busy_bits(segment, t) for view in views]
                    if all(v is not UNKNOWN for v in values):
                        both(t, "R", REG("APPLY_BUSY_LO"), [v & 0xFFFFFFFF for v in values])
                        both(t, "R", REG("APPLY_BUSY_HI"), [v >> 32 for v in values])
                elif kind in ("irq", "irq_clear"):
                    cleared = kind == "irq_clear"
                    if cleared:
                        mask = int(rng.integers(0, 1 << 32))
                        both(t, "W", IRQ_STATUS, [mask, mask])
                        for view in views:
                            view.irq_clears.setdefault(segment.index, []).append((t, mask))
                    both(t, "R", IRQ_STATUS, [view.irq_value(segment, t) for view in views])
                elif kind == "irq_enable":
                    value = int(rng.integers(0, 1 << 32))
                    both(t, "W", IRQ_ENABLE, [value, value])
                    both(t, "R", IRQ_ENABLE, [value & 0x1F] * 2)
                elif kind in ("state", "stamps", "quota", "counter", "clear") and channels:
                    for ch in (channels if final else [int(rng.choice(channels))]):
                        pair = [h[ch] for h in hosts]
                        base = CHANNEL_BASE + 0x80 * ch
                        if kind == "state":
                            both(t, "R", base + REG("CH_STATE"),
                                 [view.state_word(host, t) for view, host in zip(views, pair)])
                        elif kind == "stamps":
                            values = [view.stamps(host, t) for view, host in zip(views, pair)]
                            if all(v is not UNKNOWN for v in values):
                                for n, name in enumerate(("CH_RESTART_STAMP", "CH_COMMIT_STAMP",
                                                          "CH_PARK_STAMP")):
                                    both(t, "R", base + REG(name), [v[n] for v in values])
                        elif kind == "quota":
                            both(t, "R", base + REG("CH_QUOTA"),
                                 [view.quota_word(host, t) for view, host in zip(views, pair)])
                        elif kind == "counter":
                            for name, offset in COUNTER_REGS.items():
                                both(t, "R", base + offset,
                                     [view.counter_value(segment, host, name, t)
                                      for view, host in zip(views, pair)])
                        else:
                            name = str(rng.choice(list(COUNTER_REGS)))
                            if all(view.counter_quiet(host, name, t)
                                   for view, host in zip(views, pair)):
                                value = int(rng.integers(0, 1 << 32))
                                both(t, "W", base + COUNTER_REGS[name], [value, value])
                                for view in views:
                                    view.clears.setdefault((segment.index, ch, name), []).append(t)
                                both(t, "R", base + COUNTER_REGS[name], [0, 0])
                elif kind == "spare":
                    for _ in range(int(rng.integers(1, 5))):
                        tap = int(rng.integers(0, BANK_TAPS))
                        value = int(rng.integers(-(1 << 17), 1 << 17))
                        address = coef_address(SPARE_BANK, tap)
                        both(t, "W", address, [value, value])
                        both(t, "R", address, [value, value])
                elif kind == "locked":
                    named = set()
                    for ch in channels:
                        if ch in protected:
                            continue
                        history = [(s, w) for s, w in hosts[0][ch].word0 if s < t - 1]
                        if history and not any(abs(s - t) <= 1 for s, _ in hosts[0][ch].word0):
                            named.add((history[-1][1] >> 4) & 7)
                    if named:
                        bank = int(rng.choice(sorted(named)))
                        tap = int(rng.integers(0, len(banks[bank])))
                        address = coef_address(bank, tap)
                        both(t, "W", address, [int(rng.integers(0, 1 << 18))] * 2, error=1)
                        both(t, "R", address, [int(banks[bank][tap])] * 2)
                elif kind == "coef_read":
                    bank = int(rng.choice([0, 1, 2, 3, 4, 5, VARIANT_BANK]))
                    tap = int(rng.integers(0, len(banks[bank])))
                    both(t, "R", coef_address(bank, tap), [int(banks[bank][tap])] * 2)
                elif kind == "unmapped":
                    address = unmapped_address(rng, num_ch)
                    if rng.random() < 0.5:
                        both(t, "R", address, [0, 0], error=1)
                    else:
                        both(t, "W", address, [int(rng.integers(0, 1 << 32))] * 2, error=1)
                elif kind == "read_only":
                    if rng.random() < 0.5 or not channels:
                        address = int(rng.choice(RO_GLOBAL))
                    else:
                        address = (CHANNEL_BASE + 0x80 * int(rng.choice(channels))
                                   + int(rng.choice(RO_CHANNEL)))
                    both(t, "W", address, [int(rng.integers(0, 1 << 32))] * 2, error=1)
                elif kind == "bad_command":
                    choice = int(rng.integers(0, 3))
                    ch = int(rng.integers(0, num_ch))
                    if choice == 0:
                        value = ch | COMMIT_BIT | FLUSH_BIT
                    elif choice == 1:
                        value = ch
                    else:
                        value = int(rng.integers(num_ch, 64)) | COMMIT_BIT
                    both(t, "W", COMMAND, [value, value], error=1)
                    for view in views:
                        view.extra_refused.setdefault(segment.index, []).append(t)
    return out


# CASE

class Case:
    def __init__(self, seed, build, profile_name):
        self.seed = seed
        self.build = build
        self.profile = PROFILES[profile_name]

    def draw(self, attempt):
        rng = rng_for(self.seed, self.build, "plan", attempt)
        profile = self.profile
        build = self.build
        num_ch, budget = BUILDS[build]
        self.homes = draw_homes(rng, build, profile)
        self.banks, self.variant_code = bank_contents(rng)
        units = sum(shadow.RATE_UNITS[shadow.RATE_CODE[h.cap]] for h in self.homes.values())
        s_min = max(len(self.homes) + 16, math.ceil(100 * units / budget))
        self.spacing = s_min if rng.random() < 0.4 else s_min + int(rng.integers(0, s_min // 3 + 1))
        self.ready = int(rng.choice(READY_PERCENT))
        total = int(rng.integers(*profile["length"]))
        quiet_end = bound_samples(self.spacing) + RETIRE + 1500

        dense = None
        if rng.random() < profile["overloads"]:
            start = int(rng.integers(total // 6, total // 3))
            dense = (start, start + int(rng.integers(*OVERLOAD_SAMPLES)))

        # bursts on the air
        scenario = Scenario(rng, ebn0_db=float(rng.uniform(14.0, 25.0)))
        self.epochs = {}
        for ch, home in self.homes.items():
            self.epochs[ch] = plan_traffic(rng, scenario, home, total, profile,
                                           self.variant_code, quiet_end, dense)
        scenario.last_sample = max(scenario.last_sample, total - 6144)
        self.scenario = scenario
        self.samples = scenarios.freeze(scenario)
        self.total = len(self.samples)
        self.quiet_end = quiet_end + (self.total - total)

        # overload, resets, stalls and channel A
        self.overload = None
        if dense is not None:
            length = (dense[1] - dense[0]) * self.spacing
            drained = -(-(POOL_PAGES[build] * 64) // self.spacing) + bound_samples(self.spacing)
            end = dense[1] + 1 + drained
            if end < self.total - self.quiet_end - 2000:
                self.overload = (dense[0], length, end)
        self.resets = []
        if self.overload is None and rng.random() < profile["resets"]:
            count = 1 if rng.random() < 0.7 else 2
            picks = sorted(int(s) for s in rng.integers(self.total // 4, self.total * 3 // 4,
                                                        count))
            self.resets = [(s, int(rng.integers(1, 25))) for s in picks
                           if all(abs(s - p) > 3000 for p in picks if p != s)][:count]
        cuts = [0] + [s for s, _ in self.resets] + [self.total]
        self.segments = [Segment(n, a, b, self.samples, self.banks)
                         for n, (a, b) in enumerate(zip(cuts, cuts[1:]))]
        if self.overload is not None:
            self.segments[0].blackout = (self.overload[0] - RETIRE - 200, self.overload[2])
        self.stalls = []
        t = int(rng.integers(0, 3000))
        while True:
            length = int(rng.integers(200, STALL_MAX + 1))
            t += -(-(LIVE_WINDOW + STALL_MAX) // self.spacing) + int(rng.integers(0, 3000))
            if t >= self.total:
                break
            if self.overload is not None:
                start, _, end = self.overload
                if start - -(-(LIVE_WINDOW + STALL_MAX) // self.spacing) <= t <= end:
                    continue
            self.stalls.append((t, length))
        if self.overload is not None:
            self.stalls = sorted(self.stalls + [self.overload[:2]])
        self.touched = int(rng.choice(sorted(self.homes)))

        # host activity: the base run, and a run where channel A's activity is drawn again
        self.views = []
        hosts = {"base": {}, "touch": {}}
        for segment in self.segments:
            for name in ("base", "touch"):
                hosts[name][segment.index] = {}
            shared = []
            if rng.random() < 0.3:
                shared.append((segment.first + 1 + int(rng.integers(0, 300)), "start"))
            if rng.random() < 0.3:
                end = min(segment.last, self.total - self.quiet_end)
                if end > segment.first + 3000:
                    shared.append((int(rng.integers(segment.first + 2000, end)), "flush_all"))
            for ch, home in self.homes.items():
                stream = "host %d %d" % (ch, segment.index)
                events = host_events(rng_for(self.seed, build, stream, attempt), home, segment,
                                     self.epochs[ch], profile, self.quiet_end, self.total,
                                     shared=shared)
                host = drive_host(rng_for(self.seed, build, stream + " drive", attempt), home,
                                  segment, events, self.variant_code)
                hosts["base"][segment.index][ch] = host
                if ch == self.touched:
                    other = rng_for(self.seed, build, stream + " touched", attempt)
                    events = host_events(other, home, segment, self.epochs[ch], profile,
                                         self.quiet_end, self.total, gap=0.4, shared=shared)
                    events = [(t + int(other.integers(-800, 800)), kind, data)
                              for t, kind, data in events]
                    events = sorted((e for e in events if segment.first < e[0] < segment.last),
                                    key=lambda e: e[0])
                    if segment.first > 0 and events:
                        events[0] = (max(events[0][0], segment.first + 1),) + events[0][1:]
                    host = drive_host(other, home, segment, events, self.variant_code)
                hosts["touch"][segment.index][ch] = host
        self.views = [RunView(name, hosts[name], self.segments, build, self.spacing,
                              self.overload) for name in ("base", "touch")]

        claimed = set()
        for segment in self.segments:
            for view in self.views:
                for host in view.hosts[segment.index].values():
                    claimed |= {s + d for s in host.claimed for d in (-1, 0, 1)}
        grng = rng_for(self.seed, build, "global", attempt)
        self.globals = global_accesses(grng, self.views, self.segments, build, self.banks,
                                       {self.touched}, claimed, self.total)
        self.spare = {tap: int(v) for tap, v in
                      enumerate(grng.integers(-(1 << 17), 1 << 17, BANK_TAPS))}

    def setup_accesses(self, segment, channels):
        """ID read first, so that it meets the first sample after a reset, then cleared
        registers and the coefficient banks."""
        first = segment.first
        accesses = [(first, "R", REG("ID"), ID_VALUE, 0)]
        accesses += [a for a in reconfig.cleared_reads(first, channels)]
        for bank in list(range(6)) + [VARIANT_BANK]:
            for tap, value in enumerate(self.banks[bank]):
                accesses.append((first, "W", coef_address(bank, tap),
                                 int(value) & 0xFFFFFFFF, 0))
        for tap, value in self.spare.items():
            accesses.append((first, "W", coef_address(SPARE_BANK, tap),
                             value & 0xFFFFFFFF, 0))
        return accesses

    def write(self, out):
        counts = {}
        folders = {}
        watched = sorted(ch for ch in self.homes if ch != self.touched)
        for view in self.views:
            folder = os.path.join(out, view.name)
            shutil.rmtree(folder, ignore_errors=True)
            os.makedirs(folder)
            folders[view.name] = folder
            write_lines(os.path.join(folder, "samples.txt"), "I Q", self.samples)
            accesses = []
            closes = []
            bursts = 0
            for segment in self.segments:
                hosts = view.hosts[segment.index]
                accesses += self.setup_accesses(segment, sorted(hosts))
                last = segment.index == len(self.segments) - 1
                for ch, host in sorted(hosts.items()):
                    accesses += host.accesses
                    rows = []
                    for burst in host.result.bursts:
                        if rows:
                            rows.append(None)
                        rows.extend(burst)
                    name = "expected_%d.txt" % ch if last else \
                        "expected_%d_%d.txt" % (ch, segment.index)
                    write_lines(os.path.join(folder, name), "tdata tuser tlast", rows)
                    closes += [(ch, segment.index, segment.first + o, segment.first + c)
                               for o, c in zip(host.result.open_stamps,
                                               host.result.close_stamps)]
                    bursts += len(host.result.bursts)
                    for n_c, kind, fields in host.commands:
                        counts[(view.name, kind)] = counts.get((view.name, kind), 0) + 1
                    counts[(view.name, "refused")] = counts.get((view.name, "refused"), 0) \
                        + len(host.refused)
                    for tag, number in host.kinds.items():
                        counts[(view.name, tag)] = counts.get((view.name, tag), 0) + number
            accesses += self.globals[view.name]
            accesses.sort(key=lambda access: access[0])
            reconfig.write_accesses(os.path.join(folder, "apb.txt"), accesses)
            with open(os.path.join(folder, "plan.json"), "w") as plan:
                json.dump({"accesses": [list(a[:4]) + [a[4]] for a in accesses], "rules": []},
                          plan)
            write_lines(os.path.join(folder, "closes.txt"), "channel segment open close", closes)
            if self.resets:
                write_lines(os.path.join(folder, "reset.txt"), "before_sample cycles",
                            self.resets)
            write_lines(os.path.join(folder, "stall.txt"), "from_sample cycles", self.stalls)
            with open(os.path.join(folder, "spacing.txt"), "w") as spacing:
                spacing.write("%d\n" % self.spacing)
            errors = 40
            if self.overload is not None:
                start, length, end = self.overload
                write_lines(os.path.join(folder, "overload.txt"), "from_sample cycles drained",
                            [self.overload])
                errors = 1000000
            with open(os.path.join(folder, "options.txt"), "w") as options:
                options.write("+ready=%d +drain=%d +max_errors=%d\n"
                              % (self.ready, DRAIN_CYCLES, errors))
            with open(os.path.join(folder, "watched.txt"), "w") as listing:
                listing.write(" ".join(str(ch) for ch in watched) + "\n")
            counts[(view.name, "bursts")] = bursts
            counts[(view.name, "accesses")] = len(accesses)
        return counts


def describe(case, counts):
    plan = " ".join("%d:%d@%.0fkHz/%.0fdB" % (ch, h.cap, h.centre / 1000.0, h.level)
                    for ch, h in sorted(case.homes.items()))
    lines = ["stress %s seed %d: %d samples, spacing %d, ready %d%%, %d stalls, resets %s, "
             "overload %s" % (case.build, case.seed, case.total, case.spacing, case.ready,
                              len(case.stalls), [s for s, _ in case.resets] or "none",
                              case.overload or "none"),
             "channels %s, channel A %d" % (plan, case.touched)]
    for name in ("base", "touch"):
        tags = sorted({key for run, key in counts if run == name})
        lines.append("%s: %s" % (name, ", ".join("%s %d" % (tag, counts[(name, tag)])
                                                 for tag in tags)))
    return "\n".join(lines)


def generate(out, seed, build, profile, attempts=4):
    for attempt in range(attempts):
        case = Case(seed, build, profile)
        try:
            case.draw(attempt)
            counts = case.write(out)
        except (ScenarioError, ValueError) as error:
            print("seed %d attempt %d: %s" % (seed, attempt, error))
            continue
        print(describe(case, counts))
        # A CI seed without bursts would check registers only.
        empty = [name for name in ("base", "touch") if counts[(name, "bursts")] == 0]
        if profile == "ci" and empty:
            print("ERROR: seed %d: no burst in run %s" % (seed, ", ".join(empty)))
            return 1
        return 0
    print("seed %d: no draw could be written" % seed)
    return 1


# CHECKS AFTER THE HARNESS

def read_dump(path):
    """Bursts of a harness dump as (channel, segment, samples presented, words)."""
    bursts = []
    with open(path) as lines:
        for line in lines:
            line = line.strip()
            if line.startswith("# channel"):
                fields = line.split()
                segment = int(fields[fields.index("segment") + 1]) if "segment" in fields else 0
                bursts.append((int(fields[2]), segment, int(fields[5]), []))
            elif line and bursts:
                bursts[-1][3].append(tuple(int(v) for v in line.split()))
    return bursts


HARNESS_COMPARE = re.compile(r"ERROR: channel \d+ (delivered \d+ bursts, expected \d+|"
                             r"burst \d+ has \d+ words, expected \d+|burst \d+ word \d+: got)")


def read_expected(path):
    bursts = [[]]
    with open(path) as lines:
        for line in lines:
            if line.startswith("#"):
                continue
            if not line.strip():
                bursts.append([])
            else:
                bursts[-1].append(tuple(int(v) for v in line.split()))
    return [b for b in bursts if b]


def match_drops(delivered, expected):
    """Indices of the model's bursts that the delivered ones are, where a burst that follows
    dropped ones carries the dropped flag; None at the first burst that fits nowhere."""
    indices = []
    next_index = 0
    for words in delivered:
        for k in range(next_index, len(expected)):
            model = expected[k]
            flag = DROPPED_BIT if k > next_index else 0
            status = (model[0][0] | flag,) + tuple(model[0][1:])
            if len(words) == len(model) and tuple(words[0]) == status and \
                    [tuple(w) for w in words[1:]] == [tuple(w) for w in model[1:]]:
                indices.append(k)
                next_index = k + 1
                break
        else:
            return indices, None
    return indices, next_index


def check(directory, dump, log, harness_log, status):
    errors = []
    try:
        if counters.check(directory, log) != 0:
            errors.append("the access log or the irq pin does not match")
    except (OSError, ValueError) as error:
        errors.append("the access log cannot be read: %s" % error)
    spacing = int(open(os.path.join(directory, "spacing.txt")).read())
    limit = bound_samples(spacing)
    overload = read_overload(directory)
    closes = {}
    opens = {}
    with open(os.path.join(directory, "closes.txt")) as lines:
        for line in lines:
            if line.strip() and not line.startswith("#"):
                ch, segment, opened, closed = (int(v) for v in line.split())
                closes.setdefault((ch, segment), []).append(closed)
                opens.setdefault((ch, segment), []).append(opened)
    bursts = []
    if not os.path.exists(dump):
        errors.append("no dump of the delivered bursts")
    else:
        bursts = read_dump(dump)

    # the harness compares exactly, except where an overload may drop bursts
    with open(harness_log) as lines:
        output = lines.read().splitlines()
    if not any(" channels compared, " in line for line in output):
        errors.append("the harness did not finish")
    if overload is None:
        if status != 0:
            errors.append("the harness failed with status %d" % status)
    else:
        others = [line for line in output
                  if line.startswith("ERROR:") and not HARNESS_COMPARE.match(line)]
        errors += ["harness: %s" % line[7:] for line in others]

    # which model burst each delivered one is
    index = {}
    dropped = 0
    by_channel = {}
    for ch, segment, after, words in bursts:
        by_channel.setdefault((ch, segment), []).append((after, words))
    for (ch, segment), got in sorted(by_channel.items()):
        if overload is None:
            index[(ch, segment)] = list(range(len(got)))
            continue
        path = os.path.join(directory, "expected_%d.txt" % ch)
        model = read_expected(path) if os.path.exists(path) else []
        found, end = match_drops([words for _, words in got], model)
        if end is None:
            errors.append("channel %d burst %d after sample %d is no model burst, with or "
                          "without drops before it" % (ch, len(found), got[len(found)][0]))
        index[(ch, segment)] = found
        kept = set(found)
        for k in range(len(model)):
            if k in kept:
                continue
            dropped += 1
            close = closes[(ch, segment)][k]
            if close < overload[0] - limit or opens[(ch, segment)][k] > overload[2]:
                errors.append("channel %d burst %d from sample %d to %d is dropped outside the "
                              "overload" % (ch, k, opens[(ch, segment)][k], close))

    worst = 0
    for (ch, segment), got in sorted(by_channel.items()):
        expected = closes.get((ch, segment), [])
        for (after, words), k in zip(got, index[(ch, segment)]):
            starts = [n for n, (_, user, _) in enumerate(words) if user >> 6 & 1]
            ends = [n for n, (_, user, _) in enumerate(words) if user >> 7 & 1]
            lasts = [n for n, (_, _, last) in enumerate(words) if last]
            if starts != [0] or ends != [len(words) - 1] or lasts != ends:
                errors.append("channel %d burst after sample %d has starts %s, ends %s, TLAST %s"
                              % (ch, after, starts, ends, lasts))
            if k >= len(expected):
                errors.append("channel %d delivered a burst that the model does not close" % ch)
                continue
            if overload is not None and overload[0] - limit <= expected[k] <= overload[2]:
                continue
            latency = after - expected[k]
            worst = max(worst, latency)
            if latency > limit:
                errors.append("channel %d burst %d left %d samples after its close, the bound "
                              "is %d" % (ch, k, latency, limit))
    for line in errors[:20]:
        print("ERROR: %s" % line)
    print("%d bursts, one start and one end each checked; longest close to status word %d "
          "samples (%d cycles at the spacing), bound %d cycles%s"
          % (len(bursts), worst, worst * spacing, BOUND_CYCLES,
             "; %d bursts dropped in the overload" % dropped if overload else ""))
    if errors:
        print("TEST FAILED with %d errors" % len(errors))
        return 1
    print("TEST PASSED")
    return 0


def read_overload(directory):
    path = os.path.join(directory, "overload.txt")
    if not os.path.exists(path):
        return None
    with open(path) as lines:
        return [[int(v) for v in line.split()] for line in lines
                if line.strip() and not line.startswith("#")][0]


def outside_overload(directory, ch, bursts, overload):
    """The bursts of a run with an overload that the overload cannot touch, with the dropped
    flag cleared, as (model index, words); None where they match no model burst."""
    spans = []
    with open(os.path.join(directory, "closes.txt")) as lines:
        for line in lines:
            if line.strip() and not line.startswith("#"):
                channel, _, opened, closed = (int(v) for v in line.split())
                if channel == ch:
                    spans.append((opened, closed))
    path = os.path.join(directory, "expected_%d.txt" % ch)
    model = read_expected(path) if os.path.exists(path) else []
    found, end = match_drops(bursts, model)
    if end is None:
        return None
    limit = bound_samples(int(open(os.path.join(directory, "spacing.txt")).read()))
    kept = []
    for k, words in zip(found, bursts):
        opened, closed = spans[k]
        if closed < overload[0] - limit or opened > overload[2]:
            status = (words[0][0] & ~DROPPED_BIT,) + tuple(words[0][1:])
            kept.append((k, [status] + [tuple(w) for w in words[1:]]))
    return kept


def same(first, second, watched_file):
    """The bursts of every watched channel in two runs: equal in the last segment, and in an
    earlier one each run's list a prefix of the other's, because a reset loses what was
    queued at it. Where an overload may drop bursts, a drop in one run and not in the other
    is allowed, because the drain order couples the channels, so only the bursts that open
    after the pool has drained or close before the overload are compared."""
    directory = os.path.dirname(watched_file)
    overload = read_overload(directory)
    with open(watched_file) as lines:
        watched = [int(w) for line in lines if not line.startswith("#") for w in line.split()]
    if not watched:
        print("ERROR: no channel to compare")
        return 1
    runs = []
    for path in (first, second):
        if not os.path.exists(path):
            print("ERROR: %s is missing" % path)
            return 1
        runs.append(read_dump(path))
    last = max([b[1] for run in runs for b in run] + [0])
    errors = 0
    for ch in watched:
        lists = [[[b[3] for b in run if b[0] == ch and b[1] == segment]
                  for segment in range(last + 1)] for run in runs]
        if overload is not None:
            lists = [[outside_overload(directory, ch, lst[0], overload)] for lst in lists]
            if any(lst[0] is None for lst in lists):
                errors += 1
                print("ERROR: channel %d delivered a burst that is no model burst" % ch)
                continue
        for segment in range(len(lists[0])):
            a, b = lists[0][segment], lists[1][segment]
            common = min(len(a), len(b))
            bad = a[:common] != b[:common] or (segment == len(lists[0]) - 1 and len(a) != len(b))
            if bad:
                errors += 1
                print("ERROR: channel %d segment %d: %d and %d bursts, %d of the common ones "
                      "differ" % (ch, segment, len(a), len(b),
                                  sum(1 for x, y in zip(a, b) if x != y)))
        print("channel %d: %s bursts%s" % (ch, "/".join(str(len(s)) for s in lists[0]),
                                           " outside the overload" if overload else ""))
    if errors:
        print("TEST FAILED with %d differences" % errors)
        return 1
    print("TEST PASSED")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(description="Random reconfiguration soak on rdm_top.")
    sub = parser.add_subparsers(dest="command", required=True)
    make = sub.add_parser("generate", help="write the base and touched runs of one seed")
    make.add_argument("--out", required=True)
    make.add_argument("--seed", type=int, required=True)
    make.add_argument("--build", choices=sorted(BUILDS), required=True)
    make.add_argument("--profile", choices=sorted(PROFILES), default="ci")
    after = sub.add_parser("check", help="check a run's dump and access log")
    after.add_argument("case")
    after.add_argument("--dump", required=True)
    after.add_argument("--log", required=True)
    after.add_argument("--harness", required=True, help="the harness's output")
    after.add_argument("--status", type=int, required=True, help="the harness's exit status")
    pair = sub.add_parser("same", help="compare the untouched channels of two runs")
    pair.add_argument("first")
    pair.add_argument("second")
    pair.add_argument("watched")
    args = parser.parse_args(argv)
    if args.command == "generate":
        return generate(args.out, args.seed, args.build, args.profile)
    if args.command == "check":
        return check(args.case, args.dump, args.log, args.harness, args.status)
    return same(args.first, args.second, args.watched)


if __name__ == "__main__":
    sys.exit(main())
