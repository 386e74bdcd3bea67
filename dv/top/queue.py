import argparse
import collections
import copy
import dataclasses
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, HERE)

from rdm_model import tx  # noqa: E402
from rdm_model.channel import BurstPlacement, Channel  # noqa: E402
from rdm_model.fixed.frm import CAUSE_NAMES, NORMAL, TRUNCATED  # noqa: E402
from review import (DRAIN, Sent, Stream, bit_errors, check, delivered_index,  # noqa: E402
                    delivered_length, expected_bits, sps, write_plan)
from scenarios import (Run, ScenarioError, block_end_stamp, case_rng, freeze,  # noqa: E402
                       frequency_plan, model_run, payload_bits, spacing, write_run)

LEVEL = -34.0
EBN0 = 25.0
START = 1500
SLOW = dict(rows=16, cols=16, max_blocks=1, sync_len=16, post_len=8, post_win=2)
FAST = dict(rows=4, cols=4, max_blocks=4, sync_len=8, post_len=12, post_win=2)
FAST_BLOCKS = 4
SLOW_CHANNELS = {"large": 47, "small": 7}


@dataclasses.dataclass
class Case:
    builder: object
    builds: tuple
    options: str = ""


# STIMULUS

def synthesize(stream):
    """Synthesize with the stream's own noise, so that moving a burst changes nothing else."""
    draws = stream.rng
    stream.rng = np.random.default_rng(stream.noise_seed)
    try:
        vars(stream).pop("synthesize", None)
        freeze(stream)
    finally:
        stream.rng = draws


def place(stream, transmitter, ch, cs, start, blocks, **intent):
    """A burst from a given transmitter, recorded as sent on channel ch."""
    fmt = tx.BurstFormat(cs.symbol_rate, cs.rows, cs.cols, blocks, cs.sync, cs.postamble)
    bits = stream.rng.integers(0, 2, fmt.payload_bits, dtype=np.uint8)
    burst = tx.build_burst(fmt, bits)
    placement = BurstPlacement(burst, start + stream.rng.uniform(0, 1),
                               phase=stream.rng.uniform(-np.pi, np.pi))
    transmitter.bursts.append(placement)
    end = start + (burst.length + 1) * sps(cs.symbol_rate)
    stream.last_sample = max(stream.last_sample, end)
    stream.sent.append(Sent(ch, start, end, burst, **intent))
    return placement


def shift(stream, placement, samples):
    placement.start += samples
    for sent in stream.sent:
        if sent.burst is placement.burst:
            sent.start += samples
            sent.end += samples
    stream.last_sample = max(stream.last_sample, max(s.end for s in stream.sent))


def first_block_end(stream, ch, cs):
    traced = model_run(stream, ch, trace=True)
    if not traced.open_stamps:
        raise ScenarioError("channel %d found no burst" % ch)
    return block_end_stamp(traced, 0, 1, cs.rows, cs.cols)


def aligned_mix(rng, build):
    """Channels at 2,400 sym/s with R x C = 256 and one at 9,600 sym/s with R x C = 16, whose
    first blocks all complete on the same stamp, so in one sweep.

    The burst starts are set from the nominal lengths and then moved by whole samples until
    the model's block ends agree. Returns the stream, its sets and the common stamp.
    """
    slow_count = SLOW_CHANNELS[build]
    fast_ch = slow_count
    centres = frequency_plan([2400] * slow_count + [9600, 9600])
    stream = Stream(rng, EBN0, LEVEL, 2400)
    stream.noise_seed = int(rng.integers(1 << 31))
    sets = {}
    placements = {}
    for ch in range(slow_count + 1):
        shape = FAST if ch == fast_ch else SLOW
        rate = 9600 if ch == fast_ch else 2400
        sets[ch] = stream.channel_set(ch, rate, centres[ch], LEVEL, **shape)
        stream.command(ch, 0, "COMMIT", sets[ch])

    slow_length = 32 + SLOW["sync_len"] + 256
    fast_length = 32 + FAST["sync_len"] + 16
    for ch in range(slow_count):
        placements[ch] = place(stream, stream.channels[ch], ch, sets[ch], START, 1,
                               label="16 x 16 block")
    placements[fast_ch] = place(stream, stream.channels[fast_ch], fast_ch, sets[fast_ch],
                                START + slow_length * sps(2400) - fast_length * sps(9600),
                                FAST_BLOCKS, label="4 x 4 blocks")

    for attempt in range(6):
        synthesize(stream)
        ends = block_ends(stream, sets)
        common = collections.Counter(ends[ch] for ch in range(slow_count)).most_common(1)[0][0]
        late = {ch: end - common for ch, end in ends.items() if end != common}
        print("alignment %d: block ends at %d, %d channels off" % (attempt, common, len(late)))
        if not late:
            return stream, sets, common
        for ch, samples in late.items():
            shift(stream, placements[ch], -samples)
    raise ScenarioError("block ends did not align")


def block_ends(stream, sets):
    return {ch: first_block_end(stream, ch, sets[ch]) for ch in sets}


def block_queue(build):
    """V5: every channel's first block completes in one sweep, the 9,600 sym/s channel's last
    in channel order, and its next blocks follow back to back."""
    def build_case(rng):
        stream, _, stamp = aligned_mix(rng, build)
        return stream, {"stamp": stamp}
    return build_case


def flush_queue(build):
    """V1: the aligned completion, then a flush of the 9,600 sym/s channel one sample after its
    block end, which moves it to a free frequency where a burst with an 8-symbol sync word is
    already in its prefix.

    The new burst's sync word starts the fewest symbols after the restart at which the model
    still decodes it, so its payload reaches the deinterleaver as early as the format allows.
    """
    def build_case(rng):
        stream, sets, stamp = aligned_mix(rng, build)
        fast_ch = SLOW_CHANNELS[build]
        fast = sets[fast_ch]
        old = [s for s in stream.sent if s.channel == fast_ch][0]
        old.cause = TRUNCATED
        old.delivered_blocks = 1
        old.scored = 1
        old.label = "4 x 4 blocks, flushed after the first"

        n_f = stamp + 1
        centre = frequency_plan([2400] * fast_ch + [9600, 9600])[-1]
        retuned = dataclasses.replace(fast, freq_word=tx.word_from_frequency(centre))
        stream.command(fast_ch, n_f, "FLUSH", retuned)
        transmitter = Channel(retuned.freq_word, LEVEL)
        stream.sources[("retuned", fast_ch)] = transmitter
        restart = n_f + 1

        # The lead is searched on the flushed channel's own transmitters, which is cheap, and
        # then confirmed on the whole stream.
        probe = copy.copy(stream)
        probe.channels = {fast_ch: stream.channels[fast_ch]}
        probe.sources = {"retuned": transmitter}
        probe.commands = {fast_ch: stream.commands[fast_ch]}
        for lead in range(0, 33, 2):
            transmitter.bursts.clear()
            stream.sent = [s for s in stream.sent if s.label != "new burst"]
            place(stream, transmitter, fast_ch, retuned, restart - (32 - lead) * sps(9600), 2,
                  label="new burst")
            probe.last_sample = stream.last_sample
            synthesize(probe)
            if decodes(probe, fast_ch, stream.sent[-1]):
                break
            print("lead %d: the new burst does not decode" % lead)
        else:
            raise ScenarioError("no lead lets the new burst decode")
        synthesize(stream)
        if not decodes(stream, fast_ch, stream.sent[-1]):
            raise ScenarioError("the new burst decodes alone but not in the whole stream")
        if block_ends(stream, sets) != {ch: stamp for ch in sets}:
            raise ScenarioError("the new burst moved a block end")
        print("new sync word starts %d symbols after the restart" % lead)
        return stream, {"stamp": stamp, "flush": n_f, "lead": lead}
    return build_case


def decodes(stream, ch, new):
    result = model_run(stream, ch)
    return (result.causes == [TRUNCATED, NORMAL]
            and np.array_equal(payload_bits(result.bursts[1]), new.burst.bits))


CASES = {
    "block_large": Case(block_queue("large"), ("large",)),
    "block_small": Case(block_queue("small"), ("small",)),
    "flush_large": Case(flush_queue("large"), ("large",)),
    "flush_small": Case(flush_queue("small"), ("small",)),
}


# INTENT CHECKS
# These check that the model delivers every sent burst as the case was built to, not the design.

def expect_intent(stream, results):
    taken = set()
    for sent in stream.sent:
        index = delivered_index(results, sent, taken)
        if index is None:
            raise ScenarioError("the model misses a burst of channel %d" % sent.channel)
        bits = payload_bits(results[sent.channel].bursts[index])
        wanted = expected_bits(sent)
        if (results[sent.channel].causes[index] != sent.cause
                or bits.size != delivered_length(sent) or bit_errors(bits, wanted)):
            raise ScenarioError("the model does not deliver channel %d's %s as built"
                                % (sent.channel, sent.label))


# GENERATION

def generate(name, case, out, seed, attempts=4):
    """Build the case, with fresh draws while the model misses what the case was built for."""
    for attempt in range(attempts):
        try:
            stream, facts = case.builder(case_rng(seed, name, attempt))
            break
        except ScenarioError as error:
            print("%s attempt %d: %s" % (name, attempt, error))
    else:
        raise SystemExit("%s: no draw met the case's intent" % name)
    build, = case.builds
    directory = os.path.join(out, name)
    results = write_run(directory, Run("", stream), dataclasses.replace(
        case, options=" ".join([DRAIN, "+ready=50", case.options]).strip()))
    expect_intent(stream, results)
    for ch in sorted(results):
        causes = " ".join(CAUSE_NAMES[c] for c in results[ch].causes) or "none"
        print("model: channel %d ends %s" % (ch, causes))
    print("spacing %d, %s" % (spacing(stream, build),
                              ", ".join("%s %d" % item for item in sorted(facts.items()))))
    write_plan(directory, stream, results)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the decoder queue cases, or check a run "
                                                 "against the transmitted bits.")
    parser.add_argument("--out", help="one subfolder per case")
    parser.add_argument("--case", help="one case; every case when omitted")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--check", metavar="DIR", help="case folder of a finished run")
    parser.add_argument("--dump", help="bursts the harness received")
    args = parser.parse_args(argv)

    if args.check:
        if not args.dump or not os.path.exists(args.dump):
            print("ERROR: no dump of received bursts")
            return 1
        return check(args.check, args.dump)
    if not args.out:
        parser.error("--out is needed to write cases")
    names = [args.case] if args.case else list(CASES)
    for name in names:
        if name not in CASES:
            parser.error("unknown case %r, choose from %s" % (name, ", ".join(CASES)))
        generate(name, CASES[name], args.out, args.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
