import argparse
import copy
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import scenarios  # noqa: E402
from scenarios import (BANKS, Case, Run, ScenarioError, case_rng, commands_of,  # noqa: E402
                       expect_all_normal, expect_causes, freeze, frequency_plan, model_run,
                       sps, variant)
from rdm_model.fixed import channel_rx, shadow  # noqa: E402
from rdm_model.fixed.frm import NORMAL  # noqa: E402
from rdm_model.fixed.vectors import (CHANNEL_BASE, COEF_BASE, COMMAND, COMMIT_BIT,  # noqa: E402
                                     FLUSH_BIT, ID_VALUE, Scenario, write_lines, write_top)

# GLOBAL REGISTERS
IRQ_STATUS = 0x08
SAMPLE_COUNT = 0x10
RATE_USED = 0x18
PAGES_USED = 0x1C
DROP_COUNT = 0x20
APPLY_BUSY_LO = 0x28

# CHANNEL REGISTERS
REG_STATE = 0x40
REG_RESTART = 0x44
REG_COMMIT = 0x48
REG_PARK = 0x4C
REG_BURSTS = 0x54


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
    for bank in sorted(BANKS):
        for tap, value in enumerate(BANKS[bank]):
            accesses.append((first, "W", COEF_BASE + 0x100 * bank + 4 * tap, int(value), 0))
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
        expect_causes({0: middle[0]}, {0: [NORMAL]})
        expect_causes({0: last[0]}, {0: [NORMAL]})

    run.expect = expect
    return [run]


CASES = {
    "reset_traffic": Case(reset_traffic, ("large", "small"), "ci"),
}


# OUTPUT

def write_case_run(directory, run, case):
    os.makedirs(directory, exist_ok=True)
    if isinstance(run, ResetRun):
        results = write_reset_run(directory, run, case)
    else:
        results = scenarios.write_run(directory, run, case)
    write_stalls(directory, getattr(run, "stalls", []))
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
