import argparse
import copy
import os
import shutil
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import scenarios  # noqa: E402
from scenarios import (BANKS, Case, Run, ScenarioError, case_rng, commands_of,  # noqa: E402
                       expect_all_normal, expect_causes, freeze, frequency_plan, model_run,
                       sps, variant)
from rdm_model import tx  # noqa: E402
from rdm_model.fixed import channel_rx, out, shadow  # noqa: E402
from rdm_model.fixed.frm import NORMAL, TRUNCATED  # noqa: E402
from rdm_model.fixed.vectors import (CHANNEL_BASE, COEF_BANKS, COEF_BASE, COMMAND,  # noqa: E402
                                     COMMIT_BIT, FLUSH_BIT, ID_VALUE, Scenario, coef_address,
                                     lowpass_taps, write_lines, write_top)

# GLOBAL REGISTERS
IRQ_STATUS = 0x08
RATE_USED = 0x18
PAGES_USED = 0x1C
DROP_COUNT = 0x20
APPLY_BUSY_LO = 0x28
APPLY_DONE = 1 << 0
COMMIT_REFUSED = 1 << 1
BURST_DROPPED = 1 << 2

# CHANNEL REGISTERS
REG_STATE = 0x40
REG_RESTART = 0x44
REG_COMMIT = 0x48
REG_PARK = 0x4C
REG_BURSTS = 0x54
REG_QUOTA = 0x50
STATE_WAIT_IDLE = 1
STATE_WAIT_INJECT = 2


class CheckedRun(Run):
    """A run whose accesses are checked: every command and shadow write of the scenario
    expects the PSLVERR that the model's handshake gives, and restart stamps are read after
    every apply.

    drops: channel to the indices of its bursts that the stalled sink must drop.
    stalls: (sample, length) lines of stall.txt. adjust: called on the final access list.
    """

    def __init__(self, folder, scenario, drops=None, stalls=None, adjust=None, **kwargs):
        super().__init__(folder, scenario, **kwargs)
        self.drops = drops or {}
        self.stalls = stalls or []
        self.adjust = adjust


class ResetRun(Run):
    """A run cut by resets: (sample, cycles) with rst_n low for that many cycles before it."""

    def __init__(self, folder, scenario, resets, cuts=None, **kwargs):
        super().__init__(folder, scenario, **kwargs)
        self.resets = resets
        self.cuts = cuts


# SEGMENTS

def segment(scenario, first, last):
    """The part of a frozen scenario from sample first up to last, with stamps from first."""
    part = copy.copy(scenario)
    samples = scenario.samples[first:last]
    part.samples = samples
    part.synthesize = lambda: samples
    part.commands = {}
    for ch, commands in scenario.commands.items():
        inside = [(n_c - first, kind, fields) for n_c, kind, fields in commands
                  if first <= n_c < last]
        part.commands[ch] = inside
        if first and any(n_c < 1 for n_c, _, _ in inside):
            raise ScenarioError("a command of channel %d meets the first sample after reset" % ch)
    return part


def host_setup(scenario, first):
    """ID read, coefficient banks and the commands of one segment, at global sample numbers."""
    accesses = [(first, "R", 0x0000, ID_VALUE, 0)]
    for bank in sorted(b for b in BANKS if b < COEF_BANKS):
        for tap, value in enumerate(BANKS[bank]):
            accesses.append((first, "W", coef_address(bank, tap), int(value), 0))
    commands = sorted((n_c, ch, kind, fields) for ch, lst in scenario.commands.items()
                      for n_c, kind, fields in lst)
    for n_c, ch, kind, fields in commands:
        base = CHANNEL_BASE + 0x80 * ch
        for index, word in enumerate(shadow.to_words(fields)):
            accesses.append((first + n_c, "W", base + 4 * index, word, None))
        accesses.append((first + n_c, "W", COMMAND,
                         ch | (COMMIT_BIT if kind == "COMMIT" else FLUSH_BIT), None))
    return accesses


def cleared_reads(first, channels):
    """Reads in the first accesses after a reset: every count and state back at zero."""
    reads = [(RATE_USED, 0), (PAGES_USED, 0), (DROP_COUNT, 0), (APPLY_BUSY_LO, 0),
             (IRQ_STATUS, 0)]
    for ch in channels:
        base = CHANNEL_BASE + 0x80 * ch
        reads += [(base + REG_STATE, 0), (base + REG_RESTART, 0), (base + REG_COMMIT, 0),
                  (base + REG_PARK, 0), (base + REG_BURSTS, 0)]
    return [(first, "R", address, value, 0) for address, value in reads]


def write_accesses(path, accesses):
    with open(path, "w") as out:
        out.write("# sample W addr data [pslverr], or sample R addr expected [pslverr]\n")
        for sample, kind, address, data, error in accesses:
            fields = [sample, kind, address, data & 0xFFFFFFFF] + ([] if error is None else [error])
            out.write(" ".join(str(f) for f in fields) + "\n")


def write_reset_run(directory, run, case):
    """Segments between resets: every one but the last is written as expected_C_S.txt for the
    harness's prefix rule, and the last as the usual case with its closing reads."""
    scenario = run.scenario
    total = len(scenario.samples)
    cuts = [0] + [sample for sample, _ in run.resets] + [total]
    channels = sorted(scenario.channels)
    accesses = []
    earlier = []
    for index, (first, last) in enumerate(zip(cuts, cuts[1:])):
        part = segment(scenario, first, last)
        if index == len(cuts) - 2:
            results = write_top(directory, part, BANKS)
            if run.expect is not None:
                run.expect(earlier + [results])
            tail = scenarios.read_accesses(os.path.join(directory, "apb.txt"))
            tail += scenarios.closing_reads(results, run, last - first - 1)
            tail = [(first + s, kind, address, data, error)
                    for s, kind, address, data, error in tail]
            # the ID read stays first, so it shares the first cycle with the sample
            if first:
                tail = tail[:1] + cleared_reads(first, channels) + tail[1:]
            accesses += tail
        else:
            setup = host_setup(part, first)
            if first:
                setup = setup[:1] + cleared_reads(first, channels) + setup[1:]
            accesses += setup
            results = {}
            for ch in channels:
                results[ch] = channel_rx.run(part.samples, commands_of(part, ch), BANKS, channel=ch)
                rows = []
                for burst in results[ch].bursts:
                    if rows:
                        rows.append(None)
                    rows.extend(burst)
                write_lines(os.path.join(directory, "expected_%d_%d.txt" % (ch, index)),
                            "tdata tuser tlast", rows)
            earlier.append(results)
    accesses.sort(key=lambda access: access[0])
    write_accesses(os.path.join(directory, "apb.txt"), accesses)
    write_lines(os.path.join(directory, "samples.txt"), "I Q", scenario.samples)
    write_lines(os.path.join(directory, "reset.txt"), "before_sample cycles", run.resets)
    for build in case.builds:
        with open(os.path.join(directory, "spacing_%s.txt" % build), "w") as out:
            out.write("%d\n" % scenarios.spacing(run.load, build))
    options = case.options + ("" if run.cuts is None else " +cuts=%d" % run.cuts)
    with open(os.path.join(directory, "options.txt"), "w") as out:
        out.write(options.strip() + "\n")
    return results


def write_stalls(directory, stalls):
    if stalls:
        write_lines(os.path.join(directory, "stall.txt"), "from_sample cycles", [])
        with open(os.path.join(directory, "stall.txt"), "a") as out:
            for sample, length in stalls:
                out.write("%d %s\n" % (sample, length))


# CHECKED RUNS

def writes_refused(result, n_c):
    """Whether the channel's apply was still open when a command at n_c came, so the shadow
    writes before that command were refused."""
    earlier = [n for n in result.accepted if n < n_c]
    if not earlier:
        return False
    previous = max(earlier)
    return not any(previous <= n_i < n_c for n_i, _, _ in result.injections)


def mark_commands(accesses, results):
    """PSLVERR for the scenario's commands and the 12 shadow writes before each."""
    marked = list(accesses)
    for index, (sample, kind, address, data, error) in enumerate(marked):
        if kind != "W" or address != COMMAND:
            continue
        ch = data & 0x3F
        refused = writes_refused(results[ch], sample)
        marked[index] = (sample, kind, address, data, 0)
        base = CHANNEL_BASE + 0x80 * ch
        for back in range(index - 12, index):
            s, k, a, d, _ = marked[back]
            if s != sample or k != "W" or not base <= a < base + 0x30:
                raise ScenarioError("shadow writes of a command are not in order")
            marked[back] = (s, k, a, d, int(refused))
    return marked


def state_word(fields, apply_state=0):
    return (apply_state | (fields["ENABLE"] << 4) | (fields["RATE"] << 5)
            | ((fields["BANK"] & 7) << 8))


def apply_reads(results, total):
    """Stamp and state reads once every apply has surely retired and before the channel's
    next command."""
    reads = []
    for ch, result in results.items():
        for n_i, fields, flush in result.injections:
            t = n_i + channel_rx.RETIRE_MARGIN + 64
            later = [n for n in result.accepted if n > n_i]
            if t >= total - 1 or (later and t >= min(later) - 64):
                continue
            base = CHANNEL_BASE + 0x80 * ch
            commit = max(n for n in result.accepted if n <= n_i)
            reads += [(t, "R", base + REG_STATE, state_word(fields), 0),
                      (t, "R", base + REG_RESTART, n_i + 1, 0),
                      (t, "R", base + REG_COMMIT, commit, 0)]
            if not flush and n_i - channel_rx.D_APPLY in result.parks:
                reads.append((t, "R", base + REG_PARK, (n_i - channel_rx.D_APPLY) & 0xFFFF, 0))
    return reads


def replace_read(accesses, address, value, sample=None):
    changed = 0
    for index, (s, kind, a, d, error) in enumerate(accesses):
        if kind == "R" and a == address and (sample is None or s == sample):
            accesses[index] = (s, kind, a, value, error)
            changed += 1
    if not changed:
        raise ScenarioError("no read of 0x%04x to change" % address)


def write_expected(directory, ch, bursts):
    rows = []
    for burst in bursts:
        if rows:
            rows.append(None)
        rows.extend(burst)
    write_lines(os.path.join(directory, "expected_%d.txt" % ch), "tdata tuser tlast", rows)


def write_checked_run(directory, run, case, banks=BANKS):
    results = write_top(directory, run.scenario, banks)
    last = len(run.scenario.samples) - 1
    dropped = 0
    for ch, lost in run.drops.items():
        if max(lost) >= len(results[ch].bursts):
            raise ScenarioError("channel %d has no burst %d to drop" % (ch, max(lost)))
        results[ch].bursts = out.drop(results[ch].bursts, set(lost))
        results[ch].causes = [c for n, c in enumerate(results[ch].causes) if n not in lost]
        write_expected(directory, ch, results[ch].bursts)
        dropped += len(lost)
    if run.expect is not None:
        run.expect(results)

    accesses = mark_commands(scenarios.read_accesses(os.path.join(directory, "apb.txt")),
                             results)
    accesses += apply_reads(results, last)
    accesses += run.extra + scenarios.closing_reads(results, run, last)
    for ch, lost in run.drops.items():
        replace_read(accesses, CHANNEL_BASE + 0x80 * ch + REG_BURSTS, len(results[ch].bursts))
    if dropped:
        replace_read(accesses, DROP_COUNT, getattr(run, "drops_at_end", dropped), last)
        status = APPLY_DONE | BURST_DROPPED | (COMMIT_REFUSED if run.refused_commands else 0)
        replace_read(accesses, IRQ_STATUS, status, last)
    if run.adjust is not None:
        accesses = run.adjust(accesses, results)
    accesses.sort(key=lambda access: access[0])
    write_accesses(os.path.join(directory, "apb.txt"), accesses)
    for build in case.builds:
        spacing = getattr(run, "spacing", None) or scenarios.spacing(run.load, build)
        with open(os.path.join(directory, "spacing_%s.txt" % build), "w") as out_file:
            out_file.write("%d\n" % spacing)
    with open(os.path.join(directory, "options.txt"), "w") as out_file:
        out_file.write(case.options + "\n")
    return results


def shadow_accesses(sample, ch, fields, error):
    base = CHANNEL_BASE + 0x80 * ch
    return [(sample, "W", base + 4 * index, word, error)
            for index, word in enumerate(shadow.to_words(fields))]


def host_command(sample, ch, kind, fields, error):
    """Shadow writes and a COMMAND that the model does not see, with their PSLVERR."""
    bit = {"COMMIT": COMMIT_BIT, "FLUSH": FLUSH_BIT}[kind]
    return shadow_accesses(sample, ch, fields, 0) + [(sample, "W", COMMAND, ch | bit, error)]


# RESET IN MID-TRAFFIC

def reset_traffic(rng):
    """Two resets in mid-traffic, the first one cutting a packet on m_axis.

    Before the first reset channel 0 closes a long burst while the sink is stalled, and the
    sink is released one sample before the reset, so the reset meets the packet. Channel 2 is
    inside a burst on the air at both resets. After each reset the ID read shares the first
    cycle with an input sample and a TREADY change, the cleared registers are read, and every
    channel is configured again. The harness compares the bursts delivered before a reset
    with the model run up to it by the prefix rule, and the last segment exactly.
    """
    scenario = Scenario(rng, ebn0_db=25.0)
    rates = [9600, 4800, 2400]
    chans = [0, 2, 5]
    plan = dict(zip(chans, frequency_plan(rates, spacing=2.6)))
    sets = {}
    shapes = {0: dict(rows=16, cols=16, max_blocks=1), 2: dict(rows=8, cols=8, max_blocks=2),
              5: dict(rows=4, cols=4, max_blocks=2, post_len=12)}
    for ch, rate in zip(chans, rates):
        sets[ch] = scenario.channel_set(ch, rate, plan[ch], -20.0, **shapes[ch])
        scenario.command(ch, 0, "COMMIT", sets[ch])

    # segment 0: one long burst on channel 0, a burst on channel 2 crossing the reset
    end0 = scenario.burst(0, sets[0], 1500, blocks=1)
    first_reset = end0 + 500
    scenario.burst(2, sets[2], first_reset - 140 * sps(4800), blocks=2)
    scenario.burst(5, sets[5], 1200, blocks=1)

    # segment 1: channels configured again, channel 0 on a smaller shape
    after = {0: variant(sets[0], rows=8, cols=8, max_blocks=2), 2: sets[2], 5: sets[5]}
    for offset, ch in zip((1, 40, 90), chans):
        scenario.command(ch, first_reset + offset, "COMMIT", after[ch])
    start = first_reset + 1500
    end = scenario.burst(0, after[0], start, blocks=2)
    end = scenario.burst(2, after[2], end + 1000, blocks=1)
    second_reset = end - 60 * sps(4800)

    # a commit on channel 2 still waits for its park at the second reset
    scenario.command(2, second_reset - 200, "COMMIT", variant(after[2], rows=4, cols=8))

    # segment 2: one channel only, at once
    scenario.command(0, second_reset + 1, "COMMIT", after[0])
    scenario.burst(0, after[0], second_reset + 1500, blocks=2)
    freeze(scenario)

    # sink stalled from before channel 0 closes until one sample before the reset
    traced = model_run(scenario, 0, until=first_reset)
    if not traced.close_stamps:
        raise ScenarioError("channel 0 closed nothing before the reset")
    stall_from = traced.close_stamps[0] - 200
    run = ResetRun("", scenario, [(first_reset, 16), (second_reset, 1)], cuts=1)
    run.stalls = [(stall_from, "%ds-12" % (first_reset - stall_from))]

    def expect(segments):
        before, middle, last = segments
        if len(before[0].bursts) != 1:
            raise ScenarioError("channel 0 does not close one burst before the first reset")
        for part in (before, middle):
            if part[2].bursts or not part[2].open_at_end:
                raise ScenarioError("channel 2 is not inside a burst at a reset")
        if middle[2].parks or len(middle[2].accepted) != 2:
            raise ScenarioError("channel 2 has no commit waiting at the second reset")
        expect_causes({0: middle[0]}, {0: [NORMAL]})
        expect_causes({0: last[0]}, {0: [NORMAL]})

    run.expect = expect
    return [run]


# COMMIT AND FLUSH

def busy_windows(result, total):
    windows = []
    for n_c in result.accepted:
        later = [n_i for n_i, _, _ in result.injections if n_i >= n_c]
        windows.append((n_c - 1, (later[0] if later else total) + channel_rx.RETIRE_MARGIN))
    return windows


def commit_flush(rng):
    """Repeated commits and flushes on a live channel, and on a disabled one.

    Channel 0 parks for a commit, is flushed inside a burst, and then gets a commit inside a
    burst that a flush replaces in WAIT_IDLE: the flush writes another set, which is refused,
    and applies the committed one at once. Channel 1 is committed and flushed while disabled,
    enabled, disabled through a park and enabled again by a flush. The apply state, the
    frozen shadow set and the refusals of writes and commands are read while an apply is
    open, and the stamps after every apply.
    """
    scenario = Scenario(rng, ebn0_db=25.0)
    centres = frequency_plan([9600, 4800])

    # channel 0
    a = scenario.channel_set(0, 9600, centres[0], -20.0, rows=8, cols=8, max_blocks=3)
    scenario.command(0, 0, "COMMIT", a)
    end = scenario.burst(0, a, 1500, blocks=2)
    b = variant(a, freq_word=tx.word_from_frequency(centres[0] + 800))
    commit_b = end + 1000
    scenario.command(0, commit_b, "COMMIT", b)
    end = scenario.burst(0, b, commit_b + 1500, blocks=3, offset_hz=800)
    end = scenario.burst(0, b, end + 1500, blocks=2, offset_hz=800)
    end = scenario.burst(0, b, end + 1500, blocks=3, offset_hz=800)
    c = variant(b, rows=4, cols=8, max_blocks=4)
    end = scenario.burst(0, c, end + 2500, blocks=2, offset_hz=800)
    idle_flush = end + 1500

    # channel 1
    e = scenario.channel_set(1, 4800, centres[1], -20.0, rows=8, cols=8, max_blocks=2)
    off = variant(e, enable=False)
    t = 3000
    scenario.command(1, t, "COMMIT", off)
    scenario.command(1, t + 3000, "FLUSH", variant(off, freq_word=tx.word_from_frequency(500.0)))
    scenario.command(1, t + 6000, "COMMIT", e)
    end1 = scenario.burst(1, e, t + 7500, blocks=2)
    scenario.command(1, end1 + 1000, "COMMIT", off)
    e2 = variant(e, freq_word=tx.word_from_frequency(centres[1] - 600))
    scenario.command(1, end1 + 4000, "FLUSH", e2)
    scenario.burst(1, e2, end1 + 5500, blocks=2, offset_hz=-600)
    scenario.last_sample = max(scenario.last_sample, idle_flush + 2000)
    freeze(scenario)

    traced = model_run(scenario, 0, trace=True)
    flush_b = scenarios.block_end_stamp(traced, 1, 1, 8, 8) + 100
    scenario.command(0, flush_b, "FLUSH", b)
    traced = model_run(scenario, 0, trace=True)
    inside = scenarios.block_end_stamp(traced, 3, 1, 8, 8) + 50
    if not scenarios.try_command(scenario, 0, inside, "COMMIT", c):
        raise ScenarioError("the commit inside the fourth burst was not taken")
    if not scenarios.try_command(scenario, 0, inside + 300, "FLUSH",
                                 variant(a, rows=16, cols=16)):
        raise ScenarioError("the flush in WAIT_IDLE was not taken")
    scenario.command(0, idle_flush, "FLUSH", c)

    # reads and refusals while an apply is open
    base = CHANNEL_BASE
    result1 = model_run(scenario, 1)
    total = len(scenario.samples)
    extra = []
    for sample, active, state in ((commit_b, a, STATE_WAIT_IDLE), (flush_b, b, STATE_WAIT_INJECT),
                                  (inside, b, STATE_WAIT_IDLE)):
        fields = shadow.from_channel_set(active)
        extra += [(sample, "R", base + REG_STATE, state_word(fields, state), 0),
                  (sample, "W", base + 4 * shadow_word("FREQ"), 0x12345678, 1),
                  (sample, "W", COMMAND, COMMIT_BIT, 1)]
        if state == STATE_WAIT_INJECT:
            extra.append((sample, "W", COMMAND, FLUSH_BIT, 1))
        if not any(low <= sample <= high for low, high in busy_windows(result1, total)):
            extra.append((sample, "R", APPLY_BUSY_LO, 1, 0))
    frozen = shadow.to_words(shadow.from_channel_set(c))
    extra.append((inside + 300, "R", base + 4 * shadow_word("FREQ"), frozen[1], 0))
    extra.append((inside + 300, "R", base + 4 * shadow_word("SHAPE"), frozen[5], 0))
    refusals = sum(1 for access in extra if access[2] == COMMAND)

    def expect(results):
        expect_causes(results, {0: [NORMAL, TRUNCATED, NORMAL, TRUNCATED, NORMAL],
                                1: [NORMAL, NORMAL]})
        scenarios.expect_payload(results, scenario, 0, [(0, 0, None), (1, 1, 1), (2, 2, None),
                                                        (3, 3, 1), (4, 4, None)])
        scenarios.expect_payload(results, scenario, 1, [(0, 0, None), (1, 1, None)])
        r0, r1 = results[0], results[1]
        if len(r0.parks) != 1 or len(r0.injections) != 5:
            raise ScenarioError("channel 0 applies %d sets with %d parks"
                                % (len(r0.injections), len(r0.parks)))
        if r0.injections[3][0] != inside + 300 or r0.injections[3][1]["ROWS"] != 4:
            raise ScenarioError("the flush in WAIT_IDLE did not apply the committed set")
        if len(r1.injections) != 5 or len(r1.parks) != 1:
            raise ScenarioError("channel 1 did not go through its five applies")

    return [CheckedRun("", scenario, expect=expect, extra=extra, refused_commands=refusals)]

def refused_flush_at_park(rng):
    """Refused COMMANDs with both COMMIT and FLUSH set, back to back on channel 0 from its
    commit until well after the park, so that one of them meets the park report.

    A refused command changes nothing, so the commit must apply at n_p + D_APPLY as if the
    host were silent, and the next burst is compared bit-exactly.
    """
    scenario = Scenario(rng, ebn0_db=25.0)
    a = scenario.channel_set(0, 9600, 20000.0, -20.0, rows=8, cols=8, max_blocks=2)
    scenario.command(0, 0, "COMMIT", a)
    end = scenario.burst(0, a, 1500, blocks=2)
    b = variant(a, rows=4, cols=8)
    t_commit = end + 600
    scenario.command(0, t_commit, "COMMIT", b)
    scenario.burst(0, b, t_commit + 2500, blocks=2)
    freeze(scenario)
    result = model_run(scenario, 0)
    if len(result.parks) != 1:
        raise ScenarioError("the commit did not park")
    n_p = result.parks[0]
    both = COMMIT_BIT | FLUSH_BIT
    extra = [(t, "W", COMMAND, both, 1) for t in range(t_commit, n_p + 100) for _ in range(10)]

    def expect(results):
        expect_causes(results, {0: [NORMAL, NORMAL]})
        scenarios.expect_payload(results, scenario, 0, [(0, 0, None), (1, 1, None)])

    return [CheckedRun("", scenario, expect=expect, extra=extra,
                       refused_commands=len(extra))]

def flush_all(rng):
    """A FLUSH of every channel of the small build before one sample, while each is inside
    a burst, so that all markers issue in one sweep. Each burst ends TRUNCATED and each
    channel's next burst is clean."""
    rates = [9600, 9600, 4800, 4800, 2400, 2400, 2400, 2400]
    shapes = {9600: (8, 8, 4), 4800: (4, 8, 3), 2400: (4, 4, 2)}
    scenario = Scenario(rng, ebn0_db=25.0)
    centres = frequency_plan(rates)
    sets = {}
    for ch, (rate, hertz) in enumerate(zip(rates, centres)):
        rows, cols, blocks = shapes[rate]
        sets[ch] = scenario.channel_set(ch, rate, hertz, -28.0, rows=rows, cols=cols,
                                        max_blocks=blocks, post_len=12, post_win=2)
        scenario.command(ch, 0, "COMMIT", sets[ch])
        end = scenario.burst(ch, sets[ch], 1000 + 10 * sps(rate) + 300 * ch, blocks=blocks)
        scenario.burst(ch, sets[ch], end + 1500, blocks=1)
    freeze(scenario)
    opened = max(model_run(scenario, ch).open_stamps[0] for ch in sets)
    flush = opened + 40 * sps(9600)
    for ch in sets:
        scenario.command(ch, flush, "FLUSH", sets[ch])

    def expect(results):
        for ch in sets:
            expect_causes(results, {ch: [TRUNCATED, NORMAL]})
            scenarios.expect_payload(results, scenario, ch, [(1, 1, None)])
            if results[ch].injections[-1][0] != flush:
                raise ScenarioError("channel %d did not take the flush" % ch)

    return [CheckedRun("", scenario, expect=expect)]

def commit_edges(rng):
    """Commits one sample before, on and after the stamps at which a burst opens and closes,
    and one whose n_c comes just before the 16-bit stamp wraps while its park comes after.

    Each commit changes the shape, so the next burst shows where the channel parked and
    restarted. The commit in a burst that is still closing must wait for present to fall.
    """
    scenario = Scenario(rng, ebn0_db=25.0)
    shapes = [dict(rows=4, cols=4), dict(rows=2, cols=8)]
    sets = [scenario.channel_set(0, 9600, 30000.0, -20.0, max_blocks=2, post_len=12,
                                 **shapes[0])]
    for k in range(1, 8):
        sets.append(variant(sets[0], **shapes[k % 2]))
    scenario.command(0, 0, "COMMIT", sets[0])
    starts = []
    start = 1500
    for k in range(7):
        if k == 6:
            start = max(start, 65536 - 4000)
        starts.append(start)
        start = scenario.burst(0, sets[k], start, blocks=1) + 2200
    scenario.burst(0, sets[7], start, blocks=1)
    freeze(scenario)

    edges = [("open", -1), ("open", 0), ("open", 1), ("close", 0), ("close", 1), ("close", -1)]
    for k, (edge, offset) in enumerate(edges):
        result = model_run(scenario, 0)
        stamp = (result.open_stamps if edge == "open" else result.close_stamps)[k]
        scenario.command(0, stamp + offset, "COMMIT", sets[k + 1])
    result = model_run(scenario, 0)
    if not result.open_stamps[6] < 65530 < result.close_stamps[6] - 100:
        raise ScenarioError("the seventh burst does not cross the stamp wrap")
    scenario.command(0, 65530, "COMMIT", sets[7])

    def expect(results):
        expect_causes(results, {0: [NORMAL] * 8})
        scenarios.expect_payload(results, scenario, 0, [(n, n, None) for n in range(8)])
        parks = results[0].parks
        if len(parks) != 7 or not 65536 < parks[6]:
            raise ScenarioError("the commits did not park as built")

    return [CheckedRun("", scenario, expect=expect)]


def shadow_word(name):
    return {"CTRL": 0, "FREQ": 1, "SHAPE": 5}[name]


def flush_at_park(rng):
    """A FLUSH one sample before, on and one sample after the sample at which a waiting
    commit parks the channel, on channels 0, 1 and 2.

    The commit comes inside a burst, so the channel parks on the first symbol after the
    burst whose present is low, at n_p. The case expects the flush to be accepted in
    WAIT_IDLE in all three cases. The report of n_p needs the symbol stamped n_p to pass the
    FIR, timing recovery, the detector's CORDICs and the framer, which takes longer than one
    sample spacing at the spacings used. The flush's PSLVERR is checked, so a report that
    came first would show. The flush then applies the committed set at its own n_c, and the
    channel's next burst is compared bit-exactly. One sample after n_p the model cannot
    take the commit (it reports the park first), so the model gets the flush alone, which
    gives the same output because a parked channel in SEARCH detects nothing before the
    flush. PARK_STAMP is not read for that channel, since the specification does not say
    whether an ignored report updates it.
    """
    scenario = Scenario(rng, ebn0_db=25.0)
    centres = frequency_plan([9600, 9600, 9600])
    sets = {}
    for ch in range(3):
        sets[ch] = scenario.channel_set(ch, 9600, centres[ch], -20.0, rows=8, cols=8,
                                        max_blocks=3)
        scenario.command(ch, 0, "COMMIT", sets[ch])
        end = scenario.burst(ch, sets[ch], 1500 + 700 * ch, blocks=2)
        scenario.burst(ch, variant(sets[ch], rows=4, cols=8), end + 6000, blocks=2)
    freeze(scenario)

    extra = []
    hidden = {}
    for ch, offset in ((0, -1), (1, 0), (2, 1)):
        traced = model_run(scenario, ch, trace=True)
        inside = scenarios.block_end_stamp(traced, 0, 1, 8, 8) + 40
        committed = variant(sets[ch], rows=4, cols=8)
        probe = copy.copy(scenario)
        probe.commands = {k: list(v) for k, v in scenario.commands.items()}
        probe.command(ch, inside, "COMMIT", committed)
        parked = model_run(probe, ch)
        if len(parked.parks) != 1:
            raise ScenarioError("channel %d did not park" % ch)
        n_p = parked.parks[0]
        flush = n_p + offset
        written = variant(sets[ch], rows=16, cols=16)
        if offset < 1:
            scenario.command(ch, inside, "COMMIT", committed)
            scenario.command(ch, flush, "FLUSH", written)
        else:
            extra += host_command(inside, ch, "COMMIT", shadow.from_channel_set(committed), 0)
            scenario.command(ch, flush, "FLUSH", committed)
            hidden[ch] = flush
        extra.append((flush, "R", CHANNEL_BASE + 0x80 * ch + REG_STATE,
                      state_word(shadow.from_channel_set(sets[ch]), STATE_WAIT_INJECT), 0))

    def expect(results):
        for ch in range(3):
            expect_causes(results, {ch: [NORMAL, NORMAL]})
            scenarios.expect_payload(results, scenario, ch, [(0, 0, None), (1, 1, None)])
            if results[ch].injections[-1][1]["ROWS"] != 4:
                raise ScenarioError("channel %d did not apply the committed set" % ch)

    def adjust(accesses, results):
        kept = []
        for sample, kind, address, data, error in accesses:
            ch = (address - CHANNEL_BASE) // 0x80
            if ch in hidden and address == CHANNEL_BASE + 0x80 * ch + REG_PARK:
                continue
            if (ch in hidden and sample == hidden[ch] and kind == "W"
                    and address < CHANNEL_BASE + 0x80 * ch + 0x30):
                error = 1
            kept.append((sample, kind, address, data, error))
        return kept

    return [CheckedRun("", scenario, expect=expect, extra=extra, adjust=adjust)]


def flush_traceback(rng):
    """Flushes that meet the decoder's traceback of a 16 x 16 block, on three channels at
    0, 3 and 8 samples after the block's last symbol. The block completed before the flush
    is delivered, then one TRUNCATED end. The flush applies an 8 x 8 shape, and the next
    burst on that shape is clean."""
    scenario = Scenario(rng, ebn0_db=25.0)
    centres = frequency_plan([9600] * 3)
    sets = {}
    after = {}
    for ch in range(3):
        sets[ch] = scenario.channel_set(ch, 9600, centres[ch], -20.0, rows=16, cols=16,
                                        max_blocks=2)
        after[ch] = variant(sets[ch], rows=8, cols=8)
        scenario.command(ch, 0, "COMMIT", sets[ch])
        end = scenario.burst(ch, sets[ch], 1500 + 400 * ch, blocks=2)
        scenario.burst(ch, after[ch], end + 1500, blocks=2)
    freeze(scenario)
    for ch, offset in enumerate((0, 3, 8)):
        traced = model_run(scenario, ch, trace=True)
        scenario.command(ch, scenarios.block_end_stamp(traced, 0, 1, 16, 16) + offset, "FLUSH",
                         after[ch])

    def expect(results):
        for ch in range(3):
            expect_causes(results, {ch: [TRUNCATED, NORMAL]})
            scenarios.expect_payload(results, scenario, ch, [(0, 0, 1), (1, 1, None)])

    return [CheckedRun("", scenario, expect=expect)]


# ADMISSION

POOL_PAGES = scenarios.POOL_PAGES
BUDGETS = {"large": (48, 96), "small": (8, 16)}
FULL_SPACING = 100     # S_min with the whole rate budget in use


def shaped_for_quota(cs, quota):
    """A variant of the set whose page quota is exactly quota."""
    for max_blocks in range(1, 33):
        for rows in range(1, 17):
            for cols in range(1, 17):
                if rows * cols < max(16, len(cs.postamble) + cs.post_win):
                    continue
                shaped = variant(cs, rows=rows, cols=cols, max_blocks=max_blocks)
                if shadow.quota(shadow.from_channel_set(shaped)) == quota:
                    return shaped
    raise ScenarioError("no shape has a quota of %d pages" % quota)


def inconsistent_sets(cs):
    """Enabled sets that break one admission rule each."""
    broken = []
    words = shadow.to_words(shadow.from_channel_set(cs))
    broken.append(("rate field 3", dict(RATE=3)))
    for name, changes in (
            ("R of 17", dict(rows=17, cols=1)), ("C of 0", dict(rows=16, cols=0)),
            ("R x C of 15", dict(rows=15, cols=1)),
            ("R x C below L_post + W", dict(rows=3, cols=6, postamble=tuple([1] * 18))),
            ("L_sync of 7", dict(sync=tuple([2] * 7))), ("L_post of 33", None),
            ("W of 5", dict(post_win=5)), ("MAX_BLOCKS of 0", dict(max_blocks=0)),
            ("MAX_BLOCKS of 33", dict(max_blocks=33)), ("ACQ_STEP of 5", dict(acq_step=5)),
            ("ACQ_STEP of 0", dict(acq_step=0)), ("N_TRACK of 0", dict(n_track=0)),
            ("N_MAX below N_TRACK", dict(n_track=9, n_max=8)),
            ("FADE_STEP of 0", dict(fade_step=0)), ("FADE_LIMIT of 0", dict(fade_limit=0)),
            ("FADE_THR above DET_THR", dict(fade_thr=cs.det_thr + 1))):
        if changes is None:
            continue
        broken.append((name, shadow.from_channel_set(variant(cs, **changes))))
    # a length field above 32 cannot come from a pattern, so it is written as a field
    post = dict(shadow.from_words(words))
    post["POST_LEN"] = 33
    broken.append(("L_post of 33", post))
    rate = dict(shadow.from_words(words))
    rate["RATE"] = 3
    broken[0] = ("rate field 3", rate)
    for name, fields in broken:
        if shadow.refusal(fields) is None:
            raise ScenarioError("the set with %s is not refused by the model" % name)
    return broken


def admission(build):
    def builder(rng):
        """Rate budget and page pool at their limits, and inconsistent sets.

        Channels are enabled until the rate units reach the budget exactly, and one more
        unit is refused, as is a rate change that needs one unit more. A disable frees a unit
        for the refused channel. Quotas are then raised until the pages reach the pool
        exactly, and one page more is refused. Every admission rule is broken once on a
        disabled and once on the live channel 0, whose bursts must come out bit-identical
        to the model, which never sees the refused commands. RATE_USED, PAGES_USED, STATE
        and COMMIT_STAMP are read after the refusals. A disabled set that breaks the shape
        rules is accepted.
        """
        num_ch, budget = BUDGETS[build]
        pool = POOL_PAGES[build]
        scenario = Scenario(rng, ebn0_db=25.0)
        live = scenario.channel_set(0, 9600, 0.0, -20.0, rows=8, cols=8, max_blocks=2)
        scenario.command(0, 0, "COMMIT", live)
        end = scenario.burst(0, live, 1500, blocks=2)

        # rate budget
        rates = []
        remaining = budget - 4
        while remaining > 4:
            rates.append(9600)
            remaining -= 4
        rates += {4: [2400, 2400, 4800], 3: [2400, 4800], 2: [2400, 2400], 1: [2400]}[remaining]
        sets = {0: live}
        t = 100
        for ch, rate in enumerate(rates, start=1):
            hertz = -250e3 + 500e3 * ch / num_ch
            sets[ch] = scenario.channel_set(ch, rate, hertz, -20.0, fade_limit=40)
            scenario.command(ch, t, "COMMIT", sets[ch])
            t += 40
        extra_ch = len(rates) + 1
        spare_ch = extra_ch + 1
        sets[extra_ch] = scenario.channel_set(extra_ch, 2400, 250e3, -20.0, fade_limit=40)
        sets[spare_ch] = scenario.channel_set(spare_ch, 2400, 240e3, -20.0, fade_limit=40)
        units = budget
        pages = sum(shadow.quota(shadow.from_channel_set(sets[ch])) for ch in sets
                    if ch <= len(rates))
        extra = []
        refused = [0]

        def refuse(sample, ch, kind, fields):
            extra.extend(host_command(sample, ch, kind, fields, 1))
            refused[0] += 1

        def totals(sample, rate_used, pages_used):
            extra.extend([(sample, "R", RATE_USED, rate_used, 0),
                          (sample, "R", PAGES_USED, pages_used, 0)])

        t_refuse = t + channel_rx.RETIRE_MARGIN + 200
        totals(t_refuse, units, pages)
        refuse(t_refuse, extra_ch, "COMMIT", shadow.from_channel_set(sets[extra_ch]))
        faster = rates.index(4800) + 1 if 4800 in rates else None
        if faster is not None:
            refuse(t_refuse, faster, "COMMIT",
                   shadow.from_channel_set(variant(sets[faster], symbol_rate=9600, bank=2)))
        for name, fields in inconsistent_sets(sets[extra_ch]):
            refuse(t_refuse + 1, extra_ch, "COMMIT", fields)
        for name, fields in inconsistent_sets(live)[::3]:
            refuse(t_refuse + 2, 0, "COMMIT", fields)
            refuse(t_refuse + 2, 0, "FLUSH", fields)
        base = CHANNEL_BASE + 0x80 * extra_ch
        extra.extend([(t_refuse + 3, "R", base + REG_STATE, 0, 0),
                      (t_refuse + 3, "R", base + REG_COMMIT, 0, 0),
                      (t_refuse + 3, "R", CHANNEL_BASE + REG_STATE,
                       state_word(shadow.from_channel_set(live)), 0),
                      (t_refuse + 3, "R", CHANNEL_BASE + REG_COMMIT, 0, 0)])
        totals(t_refuse + 3, units, pages)

        # a disabled set with a broken shape is taken
        garbage = shadow.from_channel_set(variant(sets[spare_ch], enable=False, rows=2, cols=2))
        scenario.commands.setdefault(spare_ch, []).append((t_refuse + 4, "COMMIT", garbage))

        # a disable frees one unit for the refused channel
        slow = rates.index(2400) + 1
        scenario.command(slow, t_refuse + 50, "COMMIT", variant(sets[slow], enable=False))
        second = scenario.burst(0, live, max(end + 2000, t_refuse + 8000), blocks=2)
        freeze(scenario)
        parked = model_run(scenario, slow)
        if len(parked.injections) != 2:
            raise ScenarioError("the disable of channel %d did not apply" % slow)
        t = parked.injections[1][0] + channel_rx.RETIRE_MARGIN + 200
        scenario.command(extra_ch, t, "COMMIT", sets[extra_ch])
        pages += shadow.quota(shadow.from_channel_set(sets[extra_ch]))
        pages -= shadow.quota(shadow.from_channel_set(sets[slow]))
        t += 100

        # page pool
        need = pool - pages
        raised = []
        for ch in range(1, extra_ch + 1):
            if ch == slow or need == 0:
                continue
            old = shadow.quota(shadow.from_channel_set(sets[ch]))
            target = min(33, old + need)
            sets[ch] = shaped_for_quota(sets[ch], target)
            scenario.command(ch, t, "COMMIT", sets[ch])
            raised.append(ch)
            need -= target - old
            t += 100
        if need:
            raise ScenarioError("the channels cannot fill the pool")
        grown = next(ch for ch in raised[::-1]
                     if shadow.quota(shadow.from_channel_set(sets[ch])) < 33)
        bigger = shaped_for_quota(sets[grown],
                                  shadow.quota(shadow.from_channel_set(sets[grown])) + 1)
        t_full = t + 2500
        totals(t_full, units, pool)
        refuse(t_full, grown, "COMMIT", shadow.from_channel_set(bigger))
        totals(t_full + 1, units, pool)
        if t_full + 600 > second:
            raise ScenarioError("the run ends before the pool test")

        def expect(results):
            expect_causes(results, {0: [NORMAL, NORMAL]})
            for ch in raised:
                if len(results[ch].injections) != 2:
                    raise ScenarioError("channel %d did not take its larger quota" % ch)

        run = CheckedRun("", scenario, expect=expect, extra=extra, refused_commands=refused[0])
        run.spacing = FULL_SPACING
        return [run]
    return builder


# COEFFICIENT BANKS

def coef_banks(rng):
    """Bank writes refused while a bank is locked and taken by the next apply once free.

    Channel 0 moves from bank 2 to bank 5, which was loaded while free, back to bank 2, and
    to bank 5 again after bank 5 was rewritten while free. Writes to bank 5 while channel 0
    uses it are refused and read back unchanged. Channel 1's shadow set names bank 6
    without a commit, which locks bank 6 until the set is written back. The model gives the
    second load of bank 5 its own bank number above 7, which the shadow words drop.
    """
    scenario = Scenario(rng, ebn0_db=25.0)
    centres = frequency_plan([9600, 4800])
    first = np.asarray(scenarios.BANKS[2], dtype=np.int64)
    alternate = np.asarray(lowpass_taps(2), dtype=np.int64)
    reloaded = (first * 7) // 8
    banks = dict(BANKS)
    banks[5] = alternate
    banks[13] = reloaded

    a = scenario.channel_set(0, 9600, centres[0], -20.0, rows=8, cols=8, max_blocks=2)
    other = scenario.channel_set(1, 4800, centres[1], -20.0, rows=8, cols=8, max_blocks=2)
    scenario.command(0, 0, "COMMIT", a)
    scenario.command(1, 0, "COMMIT", other)
    end = scenario.burst(0, a, 1500, blocks=2)
    on_first = variant(a, bank=5)
    t_first = end + 1000
    scenario.command(0, t_first, "COMMIT", on_first)
    end = scenario.burst(0, on_first, t_first + 1500, blocks=2)
    t_back = end + 1000
    scenario.command(0, t_back, "COMMIT", a)
    end = scenario.burst(0, a, t_back + 1500, blocks=2)
    t_reload = end + 1000
    on_second = variant(a, bank=5)
    t_second = t_reload + 500
    scenario.command(0, t_second, "COMMIT", on_second)
    n_c, kind, fields = scenario.commands[0][-1]
    scenario.commands[0][-1] = (n_c, kind, dict(fields, BANK=13))
    end = scenario.burst(0, on_second, t_second + 1500, blocks=2)
    scenario.command(0, end + 1000, "COMMIT", a)
    scenario.burst(1, other, 3000, blocks=1)
    scenario.last_sample = max(scenario.last_sample, end + 4000)
    freeze(scenario)

    results = channel_rx.run(scenario.samples, commands_of(scenario, 0), banks, channel=0)
    if len(results.injections) != 5:
        raise ScenarioError("channel 0 did not take its five sets")
    in_use = results.injections[1][0] + channel_rx.RETIRE_MARGIN + 100
    freed = results.injections[2][0] + channel_rx.RETIRE_MARGIN + 100
    if not in_use < t_back - 100 or not freed < t_reload - 100:
        raise ScenarioError("the applies do not leave room for the bank accesses")

    tap = coef_address

    extra = []
    for t in (0, 17, 63):
        extra += [(in_use, "W", tap(5, t), int(reloaded[t]) & 0x3FFFF, 1),
                  (in_use, "R", tap(5, t), int(alternate[t]) & 0xFFFFFFFF, 0)]
    for t in range(64):
        extra.append((t_reload, "W", tap(5, t), int(reloaded[t]) & 0x3FFFF, 0))
    extra += [(t_reload, "R", tap(5, t), int(reloaded[t]) & 0xFFFFFFFF, 0) for t in (0, 31, 63)]

    # a shadow set alone locks its bank
    ctrl1 = CHANNEL_BASE + 0x80
    own = shadow.to_words(shadow.from_channel_set(other))[0]
    extra += [(freed, "W", ctrl1, (own & ~0x70) | (6 << 4), 0),
              (freed, "W", tap(6, 5), 1234, 1),
              (freed, "W", ctrl1, own, 0),
              (freed, "W", tap(6, 5), 1234, 0),
              (freed, "R", tap(6, 5), 1234, 0)]

    def expect(results):
        expect_causes(results, {0: [NORMAL] * 4, 1: [NORMAL]})
        scenarios.expect_payload(results, scenario, 0, [(n, n, None) for n in range(4)])

    def adjust(accesses, results):
        kept = []
        for sample, kind, address, data, error in accesses:
            if coef_address(COEF_BANKS, 0) <= address < CHANNEL_BASE:
                continue
            if sample == 0 and COEF_BASE <= address < coef_address(COEF_BANKS, 0):
                error = 0
            kept.append((sample, kind, address, data, error))
        return kept

    run = CheckedRun("", scenario, expect=expect, extra=extra, adjust=adjust)
    run.banks = banks
    return [run]


# STALLED SINK

def stalled_sink(rng):
    """TREADY held low over three maximum bursts of channel 0, whose quota holds one.

    Channel 0's first burst waits in the pool, the next two are dropped whole, a commit is
    applied, and the burst after the release carries the dropped flag. DROP_COUNT is read as
    2 and cleared, QUOTA shows the pages held, and channel 1, whose burst fits its quota,
    loses nothing. Samples arrive throughout, so no input overrun may be counted.
    """
    scenario = Scenario(rng, ebn0_db=25.0)
    centres = frequency_plan([9600, 9600])
    a = scenario.channel_set(0, 9600, centres[0], -20.0, rows=16, cols=16, max_blocks=1,
                             post_len=12)
    other = scenario.channel_set(1, 9600, centres[1], -20.0, rows=8, cols=8, max_blocks=2)
    scenario.command(0, 0, "COMMIT", a)
    scenario.command(1, 0, "COMMIT", other)
    end = 1500
    for _ in range(3):
        end = scenario.burst(0, a, end, blocks=1) + 800
    moved = variant(a, freq_word=tx.word_from_frequency(centres[0] + 500))
    t_commit = end + 200
    scenario.command(0, t_commit, "COMMIT", moved)
    release = t_commit + 2500
    scenario.burst(0, moved, release + 1000, blocks=1, offset_hz=500)
    end1 = scenario.burst(1, other, 4000, blocks=2)
    scenario.burst(1, other, max(end1, release) + 2000, blocks=2)
    freeze(scenario)

    quota = shadow.quota(shadow.from_channel_set(a))
    words = 1 + -(-(16 * 16 - 2) // 16)
    pages = -(-words // 16)
    if quota != pages + 1 or 2 * pages <= quota:
        raise ScenarioError("the quota does not hold exactly one burst")
    results = model_run(scenario, 0)
    if len(results.close_stamps) != 4 or results.close_stamps[2] + 600 > t_commit:
        raise ScenarioError("channel 0 does not close three bursts before the commit")
    read_at = results.close_stamps[2] + 400
    base = CHANNEL_BASE
    extra = [(read_at, "R", DROP_COUNT, 2, 0),
             (read_at, "W", DROP_COUNT, 0, 0),
             (read_at, "R", DROP_COUNT, 0, 0),
             (read_at, "R", base + REG_QUOTA, quota | (pages << 16), 0)]

    def expect(results):
        expect_causes(results, {0: [NORMAL, NORMAL], 1: [NORMAL, NORMAL]})
        if not results[0].bursts[1][0][0] & out.DROPPED_BIT:
            raise ScenarioError("the burst after the drops has no flag")

    run = CheckedRun("", scenario, expect=expect, extra=extra, drops={0: [1, 2]},
                     stalls=[(1000, "%ds" % (release - 1000))])
    run.drops_at_end = 0
    return [run]

def stalled_flush(rng):
    """A flush and a quota shrink on a channel whose burst waits behind a stalled sink.

    With TREADY low, channel 0's first maximum burst waits in two pages and its second is
    dropped. The third is flushed inside its only block, so it closes TRUNCATED with no
    payload in a third page, which its quota of three still allows, and it carries the
    dropped flag. The fourth is dropped at its OPEN. A commit then shrinks the quota to two
    pages while three are held, so PAGES_USED charges the three held pages until the sink
    is released and drains them. The burst after the release carries the flag again.
    """
    scenario = Scenario(rng, ebn0_db=25.0)
    centres = frequency_plan([9600, 9600])
    a = scenario.channel_set(0, 9600, centres[0], -20.0, rows=16, cols=16, max_blocks=1,
                             post_len=12)
    small = variant(a, rows=4, cols=4)
    other = scenario.channel_set(1, 9600, centres[1], -20.0, rows=8, cols=8, max_blocks=2)
    scenario.command(0, 0, "COMMIT", a)
    scenario.command(1, 0, "COMMIT", other)
    end = 1500
    for _ in range(4):
        end = scenario.burst(0, a, end, blocks=1) + 800
    t_commit = end + 200
    scenario.command(0, t_commit, "COMMIT", small)
    release = t_commit + 3000
    scenario.burst(0, small, release + 1500, blocks=1)
    scenario.burst(1, other, 4000, blocks=2)
    freeze(scenario)

    traced = model_run(scenario, 0, trace=True)
    opened = traced.open_stamps[2]
    scenario.command(0, opened + 100 * sps(9600), "FLUSH", a)
    scenario.commands[0].sort(key=lambda command: command[0])
    results = model_run(scenario, 0)
    if len(results.close_stamps) != 5 or results.parks == []:
        raise ScenarioError("channel 0 does not close five bursts and park")
    quota = shadow.quota(shadow.from_channel_set(a))
    shrunk = shadow.quota(shadow.from_channel_set(small))
    other_quota = shadow.quota(shadow.from_channel_set(other))
    if (quota, shrunk) != (3, 2):
        raise ScenarioError("the quotas are not three and two pages")
    before = results.close_stamps[3] + 150
    retired = results.injections[-1][0] + channel_rx.RETIRE_MARGIN + 100
    drained = release + 1000
    if not retired < release - 50:
        raise ScenarioError("the commit does not apply before the release")
    quota_read = CHANNEL_BASE + REG_QUOTA
    extra = [(before, "R", DROP_COUNT, 2, 0),
             (before, "R", quota_read, quota | (3 << 16), 0),
             (before, "R", PAGES_USED, quota + other_quota, 0),
             (retired, "R", quota_read, shrunk | (3 << 16), 0),
             (retired, "R", PAGES_USED, 3 + other_quota, 0),
             (drained, "R", quota_read, shrunk, 0),
             (drained, "R", PAGES_USED, shrunk + other_quota, 0)]

    def expect(results):
        kept = results[0]
        if kept.causes != [NORMAL, TRUNCATED, NORMAL] or len(kept.bursts[1]) != 1:
            raise ScenarioError("channel 0 does not keep the bursts as built")
        if not all(burst[0][0] & out.DROPPED_BIT for burst in kept.bursts[1:]):
            raise ScenarioError("the bursts after the drops have no flag")

    return [CheckedRun("", scenario, expect=expect, extra=extra, drops={0: [1, 3]},
                       stalls=[(1000, "%ds" % (release - 1000))])]


# LIVE SINK AT FULL LOAD

def full_load(rates, shapes, level_dbfs):
    """Every channel at its maximum burst, all starting together, with a sink that is always
    ready: no burst may be dropped."""
    def builder(rng):
        scenario = Scenario(rng, ebn0_db=25.0)
        centres = frequency_plan(rates)
        for ch, (rate, hertz) in enumerate(zip(rates, centres)):
            rows, cols, blocks = shapes[rate]
            cs = scenario.channel_set(ch, rate, hertz, level_dbfs, rows=rows, cols=cols,
                                      max_blocks=blocks, post_len=12, post_win=2)
            scenario.command(ch, 0, "COMMIT", cs)
            start = 1000 + 10 * sps(rate)
            for _ in range(2):
                start = scenario.burst(ch, cs, start, blocks=blocks) + 1200
        freeze(scenario)
        return [CheckedRun("", scenario,
                           expect=lambda results: expect_all_normal(scenario, results))]
    return builder


ready_full = full_load([9600, 9600, 4800, 4800, 2400, 2400, 2400, 2400],
                       {9600: (8, 8, 2), 4800: (4, 8, 2), 2400: (4, 4, 1)}, -28.0)
ready_full_large = full_load([4800] * 48, {4800: (8, 8, 1)}, -33.0)


# ISOLATION NEAR PREAMBLES

def try_insert(scenario, ch, n_c, kind, cs):
    """Insert a command in stamp order if the model still takes every command of the
    channel and no outcome depends on latency."""
    commands = scenario.commands.setdefault(ch, [])
    saved = list(commands)
    commands.append((n_c, kind, shadow.from_channel_set(cs)))
    commands.sort(key=lambda command: command[0])
    try:
        taken = not model_run(scenario, ch).refused
    except channel_rx.TimingDependent:
        taken = False
    if not taken:
        scenario.commands[ch] = saved
    return taken

def isolation_near(rng):
    """Watched channels alone, and with host activity timed at their sync words.

    In the busy run every sync word of a watched channel meets a command on one of the other
    channels, each other channel gets a retune committed inside the sync word of its own
    bursts, random commits, flushes, enables, disables and rate changes follow, and
    coefficients are written. The watched channels must deliver the same bursts in both
    runs, and each run is compared with the model.
    """
    watched = {0: 9600, 3: 4800}
    active = {1: 9600, 2: 2400, 4: 2400, 5: 4800, 6: 2400, 7: 2400}
    channels = sorted(set(watched) | set(active))
    rates = [watched.get(ch) or active[ch] for ch in channels]
    plan = dict(zip(channels, frequency_plan(rates, spacing=2.6)))
    level = -24.0
    quiet = Scenario(rng)
    sets = {}
    for ch, rate in sorted(watched.items()):
        sets[ch] = quiet.channel_set(ch, rate, plan[ch], level, rows=8, cols=8, max_blocks=2)
        quiet.command(ch, 0, "COMMIT", sets[ch])
        start = 1000 + 10 * sps(rate) + int(rng.integers(0, 2000))
        for _ in range({9600: 3, 4800: 2}[rate]):
            start = quiet.burst(ch, sets[ch], start, blocks=2) + 2000 + int(rng.integers(0, 1500))
    watched_end = quiet.last_sample
    homes = {}
    for ch, rate in sorted(active.items()):
        homes[ch] = quiet.channel_set(ch, rate, plan[ch], level, rows=4, cols=8, max_blocks=2,
                                      fade_limit=40)
        blocks = 1 if rate == 2400 else 2
        start = 1000 + 10 * sps(rate) + int(rng.integers(0, 3000))
        while start + (60 + 32 * blocks) * sps(rate) < watched_end:
            end = quiet.burst(ch, homes[ch], start, blocks=blocks)
            start = end + 2000 + int(rng.integers(0, 3000))
    freeze(quiet)

    busy = copy.copy(quiet)
    busy.commands = {ch: list(lst) for ch, lst in quiet.commands.items()}
    for ch in sorted(active):
        busy.command(ch, int(rng.integers(1, 400)), "COMMIT", homes[ch])

    # each other channel retuned inside the sync word of its first burst
    others = sorted(active)
    for ch in others:
        traced = model_run(busy, ch, trace=True)
        if traced.open_stamps:
            t = traced.open_stamps[0] - (len(homes[ch].sync) // 2) * sps(active[ch])
            retune = variant(homes[ch], freq_word=tx.word_from_frequency(plan[ch] + 200.0))
            try_insert(busy, ch, t, "COMMIT", retune)

    # a command on another channel inside every watched sync word
    taken = 0
    for ch in sorted(watched):
        traced = model_run(quiet, ch, trace=True)
        for opened in traced.open_stamps:
            t = opened - (len(sets[ch].sync) // 2) * sps(watched[ch])
            for attempt in range(len(others)):
                other = others[(taken + attempt) % len(others)]
                home = homes[other]
                kind = ("COMMIT", "FLUSH")[(taken + attempt) % 2]
                retune = variant(home, freq_word=tx.word_from_frequency(
                    plan[other] + float(rng.uniform(-home.symbol_rate / 24.0,
                                                    home.symbol_rate / 24.0))))
                if try_insert(busy, other, t, kind, retune):
                    taken += 1
                    break
    stop = watched_end - 2500
    for ch in others:
        last = max(n_c for n_c, _, _ in busy.commands[ch])
        scenarios.random_activity(rng, busy, ch, homes[ch], plan[ch], level, last + 3000, stop)
    locked = sorted({sets[ch].bank for ch in watched})
    extra = scenarios.coefficient_traffic(rng, 1000, stop, locked, 6)
    if taken < 4:
        raise ScenarioError("only %d watched sync words met a command" % taken)

    def expect_quiet(results):
        expect_all_normal(quiet, results, channels=list(watched))

    return [CheckedRun("quiet", quiet, expect=expect_quiet, load=busy),
            CheckedRun("busy", busy, extra=extra)]


# RATE CHANGE AND BANK REUSE UNDER TRAFFIC

TOUCHED = 5
REUSED_BANK = 5
REUSED_ALIAS = REUSED_BANK + 8     # the model's name for the second load of the reused bank


def touched_run(scenario, banks, until=None):
    samples = scenario.samples if until is None else scenario.samples[:until]
    return channel_rx.run(samples, commands_of(scenario, TOUCHED), banks, channel=TOUCHED)


def filter_change(reuse):
    """Watched channels at 9,600, 4,800 and 2,400 sym/s, and a channel between them whose
    filter length changes while they carry bursts.

    Without reuse the channel goes from 4,800 to 2,400 sym/s (128 to 256 taps), the commit
    coming inside a burst so that it applies at the idle point after it, then to 9,600 sym/s
    (64 taps). With reuse the channel starts at 9,600 sym/s on bank 5, is moved to bank 2,
    bank 5 is rewritten with the 4,800 sym/s set once its lock is released, and the channel
    then runs at 4,800 sym/s on bank 5. In the quiet run the channel keeps its first set. The
    watched channels must deliver the same bursts in both runs.
    """
    def build(rng):
        watched = {0: 9600, 3: 4800, 6: 2400}
        order = [0, 3, TOUCHED, 6]
        plan = dict(zip(order, frequency_plan([9600, 4800, 9600, 2400])))
        level = -24.0
        banks = dict(BANKS)
        banks[REUSED_BANK] = (np.asarray(BANKS[2], dtype=np.int64) * 15) // 16
        banks[REUSED_ALIAS] = np.asarray(BANKS[1], dtype=np.int64)

        quiet = Scenario(rng)
        if reuse:
            home = quiet.channel_set(TOUCHED, 9600, plan[TOUCHED], level, bank=REUSED_BANK)
            later = [(variant(home, bank=2), 9600, 2),
                     (variant(home, symbol_rate=4800, bank=REUSED_BANK), 4800, 2)]
        else:
            home = quiet.channel_set(TOUCHED, 4800, plan[TOUCHED], level, rows=4, cols=8)
            later = [(variant(home, symbol_rate=2400, bank=0), 2400, 1),
                     (variant(home, symbol_rate=9600, bank=2, rows=8), 9600, 2)]
        quiet.command(TOUCHED, 0, "COMMIT", home)
        end = quiet.burst(TOUCHED, home, 1500, blocks=1 if not reuse else 2)
        starts = []
        for cs, rate, blocks in later:
            starts.append(end + 6000)
            end = quiet.burst(TOUCHED, cs, starts[-1], blocks=blocks)
        touched_end = end

        sets = {}
        for ch, rate in sorted(watched.items()):
            sets[ch] = quiet.channel_set(ch, rate, plan[ch], level, rows=4 if rate == 2400 else 8,
                                         cols=8, max_blocks=2)
            quiet.command(ch, 0, "COMMIT", sets[ch])
            start = 1000 + int(rng.integers(0, 1500))
            length = (32 + 16 + 32 * (1 if rate == 2400 else 2) + 16 + 4) * sps(rate)
            while start + length < touched_end:
                start = quiet.burst(ch, sets[ch], start, blocks=1) + 600 + int(rng.integers(0, 1200))
        freeze(quiet)

        busy = copy.copy(quiet)
        busy.commands = {ch: list(lst) for ch, lst in quiet.commands.items()}
        extra = []
        first_set, second_set = later[0][0], later[1][0]

        # first change, after the first burst
        busy.command(TOUCHED, starts[0] - 5000, "COMMIT", first_set)
        moved = touched_run(busy, banks)
        if len(moved.injections) != 2:
            raise ScenarioError("the first change did not apply")

        if reuse:
            # bank 5 is refused while locked, free once the replaced marker retires
            reloaded = banks[REUSED_ALIAS]
            locked_at = starts[0] - 5500
            for t in (0, 40, 63):
                extra += [(locked_at, "W", coef_address(REUSED_BANK, t), int(reloaded[t]) & 0x3FFFF, 1),
                          (locked_at, "R", coef_address(REUSED_BANK, t),
                           int(banks[REUSED_BANK][t]) & 0xFFFFFFFF, 0)]
            free_at = moved.injections[1][0] + channel_rx.RETIRE_MARGIN + 100
            commit_at = starts[1] - 1500
            if not free_at + 200 < commit_at:
                raise ScenarioError("no room to reload bank 5 between the two changes")
            for t, value in enumerate(reloaded):
                extra.append((free_at, "W", coef_address(REUSED_BANK, t), int(value) & 0x3FFFF, 0))
            extra += [(free_at + 100, "R", coef_address(REUSED_BANK, t),
                       int(reloaded[t]) & 0xFFFFFFFF, 0) for t in (0, 63, 64, 127)]
            busy.command(TOUCHED, commit_at, "COMMIT", second_set)
            n_c, kind, fields = busy.commands[TOUCHED][-1]
            busy.commands[TOUCHED][-1] = (n_c, kind, dict(fields, BANK=REUSED_ALIAS))
        else:
            # second change committed inside the 2,400 sym/s burst, applied at its end
            busy.command(TOUCHED, starts[0] + 40 * sps(2400), "COMMIT", second_set)
        result = touched_run(busy, banks)
        if len(result.injections) != 3:
            raise ScenarioError("the touched channel did not take its three sets")
        print("touched channel: applies at %s, bursts close at %s, later bursts start at %s" % (
            [n for n, _, _ in result.injections], result.close_stamps, starts))
        if not reuse and not result.close_stamps[1] <= result.injections[2][0] < starts[1]:
            raise ScenarioError("the commit inside the burst did not apply at its end")
        expect_causes({TOUCHED: result}, {TOUCHED: [NORMAL] * 3})
        scenarios.expect_payload({TOUCHED: result}, busy, TOUCHED, [(n, n, None) for n in range(3)])

        def expect_watched(results):
            expect_all_normal(quiet, results, channels=list(watched))

        runs = [CheckedRun("quiet", quiet, expect=expect_watched, load=busy),
                CheckedRun("busy", busy, expect=expect_watched, extra=extra)]
        for run in runs:
            run.banks = banks
        return runs
    return build


CASES = {
    "reset_traffic": Case(reset_traffic, ("large", "small"), "ci"),
    "commit_flush": Case(commit_flush, ("large", "small"), "ci"),
    "flush_at_park": Case(flush_at_park, ("large", "small"), "ci"),
    "refused_flush_at_park": Case(refused_flush_at_park, ("large", "small"), "ci"),
    "flush_all": Case(flush_all, ("large", "small"), "ci"),
    "commit_edges": Case(commit_edges, ("large", "small"), "ci"),
    "flush_traceback": Case(flush_traceback, ("large", "small"), "ci"),
    "admission_small": Case(admission("small"), ("small",), "ci"),
    "coef_banks": Case(coef_banks, ("large", "small"), "ci"),
    "stalled_sink": Case(stalled_sink, ("large", "small"), "ci"),
    "stalled_flush": Case(stalled_flush, ("large", "small"), "ci"),
    "ready_full": Case(ready_full, ("large", "small"), "ci", "+ready=100"),
    "isolation_near": Case(isolation_near, ("large", "small"), "ci"),
    "rate_change": Case(filter_change(False), ("large", "small"), "ci"),
    "bank_reuse": Case(filter_change(True), ("large", "small"), "ci"),
    "ready_full_large": Case(ready_full_large, ("large",), "long", "+ready=100"),
    "admission_large": Case(admission("large"), ("large",), "ci"),
}


# OUTPUT

def write_case_run(directory, run, case):
    # Files of an earlier draw, such as a channel that is gone, must not be compared.
    shutil.rmtree(directory, ignore_errors=True)
    os.makedirs(directory)
    if isinstance(run, ResetRun):
        results = write_reset_run(directory, run, case)
    elif isinstance(run, CheckedRun):
        results = write_checked_run(directory, run, case, getattr(run, "banks", BANKS))
    else:
        results = scenarios.write_run(directory, run, case)
    write_stalls(directory, getattr(run, "stalls", None) or [])
    return results


def generate(name, case, out, seed, attempts=4):
    for attempt in range(attempts):
        try:
            runs = case.builder(case_rng(seed, name, attempt))
            for run in runs:
                folder = name + ("_" + run.folder if run.folder else "")
                results = write_case_run(os.path.join(out, folder), run, case)
                print(scenarios.summary(folder, results))
            if len(runs) == 2:
                scenarios.compare_watched(out, name, runs)
            return
        except (ScenarioError, ValueError) as error:
            print("%s attempt %d: %s" % (name, attempt, error))
    raise SystemExit("%s: no draw met the scenario's intent" % name)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the reconfiguration scenarios.")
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
