import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, HERE)

from rdm_model import tx  # noqa: E402
from rdm_model.channel import DeepFade  # noqa: E402
from rdm_model.fixed import channel_rx, shadow  # noqa: E402
from rdm_model.fixed.counters import (BURST_COUNT, DROP_COUNT, FADE_ONSETS,  # noqa: E402
                                      FALSE_ALARMS, Counters, stalled_drops)
from rdm_model.fixed.frm import NO_POSTAMBLE, NORMAL  # noqa: E402
from rdm_model.fixed.out import drop as drop_bursts  # noqa: E402
from rdm_model.fixed.vectors import SETTLE, Scenario, write_lines, write_top  # noqa: E402
from counters import (BUILD_PARAMS, IRQ_APPLY_DONE, IRQ_BURST_DROPPED,  # noqa: E402
                      IRQ_COMMIT_REFUSED, OUTPUT_QUEUE_WORDS, REG, Plan, channel_reg,
                      counter_keys, model_accesses, quiet_points, reg, save)
from reconfig import host_setup, segment  # noqa: E402
from scenarios import (BANKS, ScenarioError, case_rng, commands_of, expect_causes,  # noqa: E402
                       freeze, frequency_plan, read_accesses, spacing, variant)

FREE_BANK = 7          # named by no set of these cases, so never locked
REFUSED_CHANNEL = 63   # above NUM_CH in both builds
WHOLE = "+segments=whole"  # every burst closed before a reset has drained by then


def coefficient(bank, tap):
    return reg("COEF_BASE") + reg("COEF_BANK_STRIDE") * bank + 4 * tap


def tap_read(value):
    """An 18-bit tap as a read returns it, sign-extended to 32 bits."""
    value &= reg("COEF_MASK")
    return value - (1 << 18) if value >> 17 else value


def shadow_reads(sample, ch, fields):
    return [(sample, channel_reg(ch, "SH_CTRL") + 4 * index, word)
            for index, word in enumerate(shadow.to_words(fields))]


def reset_value_reads(plan, sample, num_ch, skip=()):
    """Every global and per-channel register that the header gives a reset value."""
    names = sorted(name[4:-6] for name in REG if name.endswith("_RESET"))
    for name in names:
        if name.startswith("CH_"):
            for ch in range(num_ch):
                plan.read(sample, channel_reg(ch, name), reg(name + "_RESET"))
        elif name not in skip:
            plan.read(sample, reg(name), reg(name + "_RESET"))


def reset_line(sample, cycles, samples=False, held=None, cut=False):
    """A reset.txt line; held is ("W", addr, data) or ("R", addr)."""
    fields = ([str(sample), str(cycles)] + (["samples"] if samples else [])
              + (["cut"] if cut else []))
    if held is not None:
        fields += [held[0]] + [str(v & 0xFFFFFFFF) for v in held[1:]]
    return " ".join(fields)


def write_resets(directory, lines):
    with open(os.path.join(directory, "reset.txt"), "w") as out:
        out.write("# before_sample cycles [samples] [cut] [W addr data | R addr]\n")
        out.write("".join(line + "\n" for line in lines))


def split(directory, scenario, cuts, keep_counters):
    """Host setup and model runs of each segment between resets.

    The segments before the last reset return their runs, and the last one is written as an
    ordinary case. Every burst of an earlier segment must close SETTLE samples before its
    reset, so that it has left by then. keep_counters keeps the model's closing counter
    reads of the last segment.
    """
    total = len(scenario.samples)
    bounds = [0] + list(cuts) + [total]
    base = []
    earlier = []
    for first, last in zip(bounds, bounds[1:]):
        part = segment(scenario, first, last)
        if last == total:
            results = write_top(directory, part, BANKS)
            tail = (read_accesses(os.path.join(directory, "apb.txt")) if keep_counters
                    else model_accesses(directory))
            base += [(s + first, kind, addr, data, error) for s, kind, addr, data, error in tail]
        else:
            base += host_setup(part, first)
            runs = {ch: channel_rx.run(part.samples, commands_of(part, ch), BANKS, channel=ch)
                    for ch in sorted(scenario.channels)}
            if any(stamp > last - first - SETTLE for run in runs.values()
                   for stamp in run.close_stamps):
                raise ScenarioError("a burst closes too close to the reset at %d to drain" % last)
            earlier.append(runs)
    write_lines(os.path.join(directory, "samples.txt"), "I Q", scenario.samples)
    return base, earlier, results


def write_segment(directory, index, ch, bursts):
    write_lines(os.path.join(directory, "expected_%d_%d.txt" % (ch, index)), "tdata tuser tlast",
                [row for n, burst in enumerate(bursts)
                 for row in ([None] if n else []) + list(burst)])


# REGISTERS AFTER A RESET IN MID-TRAFFIC

def registers(rng, build, directory):
    """Every counter and status register away from its reset value, then a reset inside two
    bursts, and every register read back at its reset value.

    Before the reset the sink is stalled until channel 1 has lost a burst, channel 1 closes
    a burst as NO_POSTAMBLE with a fade onset and parks for a commit, a command is refused,
    and channel B has a commit waiting for its park when the reset comes. B is 33 in the
    large build, so that APPLY_BUSY_HI is set. During the reset samples are presented and a
    shadow write is held on the bus. The first access after it reads DROP_COUNT.
    """
    num_ch = BUILD_PARAMS[build][0]
    b = 33 if build == "large" else 5
    scenario = Scenario(rng, ebn0_db=25.0)
    centres = frequency_plan([9600, 9600])
    short = scenario.channel_set(1, 9600, centres[0], -20.0, rows=4, cols=4, post_len=12,
                                 post_win=4, max_blocks=1, fade_limit=24)
    long_ = scenario.channel_set(b, 9600, centres[1], -20.0, rows=8, cols=8, max_blocks=2)
    scenario.command(1, 0, "COMMIT", short)
    scenario.command(b, 0, "COMMIT", long_)

    # B fills the output queue, then channel 1 holds its quota and loses its third burst
    release = 29000
    scenario.burst(b, long_, 1500, blocks=2)
    for start in (10000, 16000, 22000):
        scenario.burst(1, short, start, blocks=1)
    wrong_post = variant(short, postamble=tx.random_word(rng, 12))
    end = scenario.burst(1, wrong_post, release + 1500, blocks=1,
                         deep_fades=[DeepFade(52, 12, 30.0)])
    park_commit = end + 1200
    scenario.command(1, park_commit, "COMMIT", short)

    # bursts on the air at the reset, and B's commit waiting for its park
    crossing = {1: park_commit + 3000, b: park_commit + 2000}
    scenario.burst(1, short, crossing[1], blocks=1)
    scenario.burst(b, long_, crossing[b], blocks=2)
    reset = crossing[1] + 4300
    waiting = variant(long_, rows=4, cols=16)
    scenario.command(b, reset - 600, "COMMIT", waiting)

    # after it, both channels configured again
    scenario.command(1, reset + 100, "COMMIT", short)
    scenario.command(b, reset + 200, "COMMIT", long_)
    end = scenario.burst(1, short, reset + 3000, blocks=1)
    scenario.burst(b, long_, reset + 10000, blocks=1)
    scenario.burst(1, wrong_post, end + 2500, blocks=1)
    freeze(scenario)

    base, earlier, results = split(directory, scenario, [reset], keep_counters=False)
    before = earlier[0]
    if any(run.refused for run in before.values()):
        raise ScenarioError("the model refuses a command before the reset")
    expect_causes(before, {1: [NORMAL] * 3 + [NO_POSTAMBLE], b: [NORMAL]})
    expect_causes(results, {1: [NORMAL, NO_POSTAMBLE], b: [NORMAL]})
    if not all(run.open_at_end for run in before.values()):
        raise ScenarioError("a channel is not inside a burst at the reset")
    if park_commit not in before[1].accepted or not before[1].parks:
        raise ScenarioError("channel 1 does not park before the reset")
    if reset - 600 not in before[b].accepted or before[b].parks:
        raise ScenarioError("channel %d has no commit waiting at the reset" % b)
    if not before[1].onset_stamps:
        raise ScenarioError("channel 1 has no fade onset before the reset")

    quotas = {1: shadow.quota(shadow.from_channel_set(short)),
              b: shadow.quota(shadow.from_channel_set(long_))}
    early = {}
    for ch, run in before.items():
        keep = [n for n, stamp in enumerate(run.open_stamps) if stamp < release]
        early[ch] = channel_rx.Result(bursts=[run.bursts[n] for n in keep],
                                      open_stamps=[run.open_stamps[n] for n in keep],
                                      close_stamps=[run.close_stamps[n] for n in keep])
    dropped = stalled_drops(early, quotas, release, OUTPUT_QUEUE_WORDS)
    if dropped != {1: {2}, b: set()}:
        raise ScenarioError("the stall drops %r, built for channel 1 burst 2" % dropped)
    for ch, run in before.items():
        write_segment(directory, 0, ch, drop_bursts(run.bursts, dropped[ch]))

    model = Counters()
    for ch in (1, b):
        model.add_channel(ch, before[ch], dropped=dropped[ch], cut=reset)
        model.add_burst(crossing[ch], reset)
    model.reset(reset)
    for ch in (1, b):
        model.add_channel(ch, results[ch], shift=reset)
    last = len(scenario.samples) - 1
    points = quiet_points(model, 1000, last - SETTLE, step=100) + [last]
    ahead = [p for p in points if release + SETTLE < p < min(crossing.values())]
    behind = [p for p in points if p > reset]
    if not ahead or len(behind) < 2:
        raise ScenarioError("too few quiet points around the reset")

    plan = Plan(build)
    keys = counter_keys([1, b])
    plan.write(0, reg("IRQ_ENABLE"), reg("IRQ_ALL"))
    plan.write(release + 500, reg("COMMAND"), REFUSED_CHANNEL | reg("COMMAND_COMMIT"), error=1)

    # every count away from zero
    sample = ahead[-1]
    plan.quiet_reads(sample)
    plan.counters(sample, model, keys)
    for key in [(1, BURST_COUNT), (1, FALSE_ALARMS), (1, FADE_ONSETS), (b, BURST_COUNT),
                (None, DROP_COUNT)]:
        if not model.value(key, sample):
            raise ScenarioError("%r is zero before the reset" % (key,))

    # state and status just before the reset
    sample = reset - 1
    status = IRQ_APPLY_DONE | IRQ_BURST_DROPPED | IRQ_COMMIT_REFUSED
    plan.status(sample, status, pin=1)
    plan.read(sample, reg("IRQ_ENABLE"), reg("IRQ_ALL"))
    plan.read(sample, reg("SAMPLE_COUNT"), sample)
    busy = 1 << (b % 32)
    plan.read(sample, reg("APPLY_BUSY_LO"), busy if b < 32 else 0)
    plan.read(sample, reg("APPLY_BUSY_HI"), busy if b >= 32 else 0)
    active = shadow.from_channel_set(long_)
    plan.read(sample, channel_reg(b, "CH_STATE"),
              1 | (active["ENABLE"] << 4) | (active["RATE"] << 5) | (active["BANK"] << 8))
    plan.read(sample, channel_reg(b, "CH_COMMIT_STAMP"), reset - 600)
    plan.read(sample, channel_reg(1, "CH_COMMIT_STAMP"), park_commit)
    plan.read(sample, channel_reg(1, "CH_PARK_STAMP"), before[1].parks[-1] & 0xFFFF)
    plan.read(sample, channel_reg(1, "CH_RESTART_STAMP"), before[1].restarts[-1])
    for address in (reg("RATE_USED"), reg("PAGES_USED"), channel_reg(1, "CH_QUOTA"),
                    channel_reg(b, "CH_QUOTA"), channel_reg(b, "CH_RESTART_STAMP")):
        plan.rule("nonzero", read=plan.log(sample, address))

    # the reset, with samples and a shadow write held through it
    freq = channel_reg(1, "SH_FREQ")
    written = shadow.from_channel_set(short)
    write_resets(directory, [reset_line(reset, 16, samples=True,
                                        held=("W", freq, ~shadow.to_words(written)[1]))])

    # right after it
    first = plan.read(reset, reg("DROP_COUNT"), 0)
    reset_value_reads(plan, reset, num_ch, skip=("SAMPLE_COUNT",))
    plan.read(reset, reg("SAMPLE_COUNT"), 1)
    plan.status(reset, 0, pin=0)
    for sample, address, value in (shadow_reads(reset, 1, written)
                                   + shadow_reads(reset, b, shadow.from_channel_set(waiting))):
        plan.read(sample, address, value)

    with open(os.path.join(directory, "stall.txt"), "w") as stalls:
        stalls.write("# from_sample length\n0 %ds\n" % release)

    # counts of the next segment only
    for sample in behind:
        plan.quiet_reads(sample)
        plan.counters(sample, model, keys)
    save(directory, plan, base, spacing(scenario, build), WHOLE, lead=[first])


# ACCESSES DURING AND RIGHT AFTER RESETS

def first_access(rng, build, directory):
    """Seven resets, each inside a burst of channel 2, with an access held through the reset
    and another in the first cycle after it.

    Held through the resets: a COMMIT of channel 3, whose shadow set enables it; a write to
    a tap of a free bank; a shadow write to channel 4; a read of IRQ_STATUS. Only RAM can
    keep an effect of a write across a reset, so the writes go to taps and shadow words
    that are read back after it. In the first cycle after each reset: a write of IRQ_ENABLE,
    a write of another tap, a read of SAMPLE_COUNT (zero, because the sample of that cycle
    is counted two cycles after it is presented), a refused COMMAND and an accepted COMMIT
    of a disabled set. That commit takes n_c 0 or 1, as PREADY comes in the first cycle of
    its access phase or later, and its marker restarts the channel at n_c + 1.

    The sink is stalled across the second reset from before the burst ahead of it closes,
    so that burst is still queued at the reset, is lost, and must not leave after it.

    The last two resets cut a tap write and a shadow write in their access phase. Each
    either completed at the edge that first sampled rst_n low or changed nothing, and the
    first access after the reset reads the word back.
    """
    scenario = Scenario(rng, ebn0_db=25.0)
    cs = scenario.channel_set(2, 9600, 40000.0, -20.0, rows=4, cols=4, post_len=12,
                              post_win=4, max_blocks=1, fade_limit=24)
    spare = scenario.channel_set(3, 9600, -40000.0, -20.0)
    spare = variant(spare, bank=0)
    length = 12000
    resets = [length * n for n in range(1, 8)]
    starts = [0] + resets
    for first in starts:
        commit = first + (0 if not first else 1100 if first == resets[4] else 300)
        scenario.command(2, commit, "COMMIT", cs)
        scenario.burst(2, cs, first + 1500, blocks=1)
        if first != starts[-1]:
            scenario.burst(2, cs, first + length - 4300, blocks=1)
    scenario.burst(2, cs, starts[-1] + 6000, blocks=1)
    del scenario.channels[3]
    freeze(scenario)

    base, earlier, results = split(directory, scenario, resets, keep_counters=True)
    # the sink stalls across the second reset with the burst before it still queued
    lost = 1
    stall_from = resets[lost - 1] + earlier[lost][2].close_stamps[0] - 600
    with open(os.path.join(directory, "stall.txt"), "w") as stalls:
        stalls.write("# from_sample length\n%d %ds\n"
                     % (stall_from, resets[lost] + 200 - stall_from))
    for index, runs in enumerate(earlier):
        if not runs[2].open_at_end or len(runs[2].bursts) != 1:
            raise ScenarioError("segment %d does not end inside its second burst" % index)
        write_segment(directory, index, 2, [] if index == lost else runs[2].bursts)
    expect_causes(results, {2: [NORMAL, NORMAL]})

    plan = Plan(build)
    lead = []

    def first_in(sample, kind, address, value=0, error=0):
        if kind == "W":
            plan.write(sample, address, value, error)
        elif kind == "L":
            plan.log(sample, address)
        else:
            plan.read(sample, address, value, error)
        lead.append(len(plan.accesses) - 1)
        return len(plan.accesses) - 1

    spare_words = shadow.to_words(shadow.from_channel_set(spare))
    spare_base = channel_reg(3, "SH_CTRL")
    for index, word in enumerate(spare_words):
        plan.write(500, spare_base + 4 * index, word)
    tap_before = 0x0ABCD
    plan.write(length + 600, coefficient(FREE_BANK, 5), tap_before)
    freq_before = 0x12345678
    plan.write(2 * length + 600, channel_reg(4, "SH_FREQ"), freq_before)
    cut_tap_before = 0x1C3C3
    plan.write(4 * length + 600, coefficient(FREE_BANK, 9), cut_tap_before)
    idle = shadow.from_channel_set(variant(cs, enable=False))
    for index, word in enumerate(shadow.to_words(idle)):
        plan.write(4 * length + 600, channel_reg(6, "SH_CTRL") + 4 * index, word)

    lines = []
    # 1: a COMMIT held, IRQ_ENABLE written first
    sample = resets[0]
    lines.append(reset_line(sample, 16, samples=True,
                            held=("W", reg("COMMAND"), 3 | reg("COMMAND_COMMIT"))))
    first_in(sample, "W", reg("IRQ_ENABLE"), reg("IRQ_ALL"))
    plan.read(sample, reg("IRQ_ENABLE"), reg("IRQ_ALL"))
    plan.status(sample, 0, pin=0)
    for name, value in (("CH_STATE", 0), ("CH_COMMIT_STAMP", 0), ("CH_RESTART_STAMP", 0)):
        plan.read(sample + 250, channel_reg(3, name), value)
    plan.read(sample + 250, reg("APPLY_BUSY_LO"), 0)
    plan.status(sample + 250, 0, pin=0)
    plan.read(sample + 250, spare_base, spare_words[0])

    # 2: a tap write held, another tap written first
    sample = resets[1]
    lines.append(reset_line(sample, 8, held=("W", coefficient(FREE_BANK, 5), 0x3F0F0)))
    tap_first = 0x25A5A
    first_in(sample, "W", coefficient(FREE_BANK, 6), tap_first)
    plan.read(sample, coefficient(FREE_BANK, 5), tap_read(tap_before))
    plan.read(sample, coefficient(FREE_BANK, 6), tap_read(tap_first))

    # 3: a shadow write held, SAMPLE_COUNT read first
    sample = resets[2]
    lines.append(reset_line(sample, 2, held=("W", channel_reg(4, "SH_FREQ"), ~freq_before)))
    first_in(sample, "R", reg("SAMPLE_COUNT"), 0)
    plan.read(sample, reg("SAMPLE_COUNT"), 1)
    plan.read(sample, channel_reg(4, "SH_FREQ"), freq_before)

    # 4: a read held with samples presented, a refused COMMAND first
    sample = resets[3]
    lines.append(reset_line(sample, 16, samples=True, held=("R", reg("IRQ_STATUS"))))
    first_in(sample, "W", reg("COMMAND"), REFUSED_CHANNEL | reg("COMMAND_COMMIT"), error=1)
    plan.status(sample, IRQ_COMMIT_REFUSED, pin=0)
    plan.write(sample, reg("IRQ_STATUS"), IRQ_COMMIT_REFUSED)
    plan.status(sample, 0, pin=0)
    plan.read(sample, reg("SAMPLE_COUNT"), 1)
    plan.read(sample, reg("IRQ_ENABLE"), 0)

    # 5: a COMMIT of a disabled set first, read back before channel 2 is committed again
    sample = resets[4]
    lines.append(reset_line(sample, 4))
    first_in(sample, "W", reg("COMMAND"), 6 | reg("COMMAND_COMMIT"))
    later = sample + 1050
    plan.read(later, channel_reg(6, "CH_STATE"), 0)
    plan.read(later, reg("APPLY_BUSY_LO"), 0)
    plan.status(later, IRQ_APPLY_DONE, pin=0)
    stamp = plan.log(later, channel_reg(6, "CH_COMMIT_STAMP"))
    plan.rule("one_of", read=stamp, values=[0, 1])
    plan.rule("offset", reads=[stamp, plan.log(later, channel_reg(6, "CH_RESTART_STAMP"))],
              value=1)

    # 6 and 7: a tap write and a shadow write cut by the reset, read back first
    cuts = [(coefficient(FREE_BANK, 9), cut_tap_before, 0x2A55A, tap_read),
            (channel_reg(4, "SH_FREQ"), freq_before, 0x0F1E2D3C, lambda v: v & 0xFFFFFFFF)]
    for number, (address, before, after, seen) in enumerate(cuts):
        sample = resets[5 + number]
        lines.append(reset_line(sample, 4, cut=True, held=("W", address, after)))
        plan.rule("cut", read=first_in(sample, "L", address), cut=number,
                  values=[seen(before) & 0xFFFFFFFF, seen(after) & 0xFFFFFFFF])

    write_resets(directory, lines)
    save(directory, plan, base, spacing(scenario, build), WHOLE, lead=lead)


CASES = {
    "registers": registers,
    "first_access": first_access,
}
BUILDS = ("large", "small")


def generate(name, out, seed, attempts=4):
    for build in BUILDS:
        directory = os.path.join(out, "%s_%s" % (name, build))
        for attempt in range(attempts):
            try:
                os.makedirs(directory, exist_ok=True)
                CASES[name](case_rng(seed, name, attempt), build, directory)
                print("%s: written" % directory)
                break
            except (ScenarioError, ValueError) as error:
                print("%s attempt %d: %s" % (directory, attempt, error))
        else:
            raise SystemExit("%s: no draw met the case's intent" % name)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the reset cases.")
    parser.add_argument("--out", required=True, help="one subfolder per case and build")
    parser.add_argument("--case", help="one case; every case when omitted")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)
    for name in [args.case] if args.case else list(CASES):
        if name not in CASES:
            parser.error("unknown case %r, choose from %s" % (name, ", ".join(CASES)))
        generate(name, args.out, args.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
