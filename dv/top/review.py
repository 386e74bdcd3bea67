import argparse
import dataclasses
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, HERE)

from rdm_model import tx  # noqa: E402
from rdm_model.channel import (BurstPlacement, Channel, DeepFade, noise_variance,  # noqa: E402
                               synthesize, to_int16)
from rdm_model.fixed import shadow  # noqa: E402
from rdm_model.fixed.frm import CAUSE_NAMES, LOST, NO_POSTAMBLE, NORMAL  # noqa: E402
from rdm_model.fixed.vectors import CHANNEL_BASE, COMMAND, COMMIT_BIT, TAIL, Scenario  # noqa: E402
from scenarios import (Run, ScenarioError, case_rng, freeze, payload_bits,  # noqa: E402
                       try_command, variant, write_run)

DRAIN = "+drain=40000"

# With the residue of each neighbour taken as white noise at the 40 dB rejection that the
# coefficient sets must reach, the weak channel sees 9.9 dB of Eb/(N0 + I0) at this point,
# about 1.6 dB above its 1e-3 point in AWGN, so its 496 bits must all be right.
ADJACENT_EBN0_DB = 12.0


# STIMULUS

@dataclasses.dataclass
class Sent:
    """One transmitted burst and what the case asks of its delivery."""
    channel: int
    start: int
    end: int
    burst: object
    mode: str = "require"           # require, either (as built or missed), measure or observe
    cause: int = NORMAL
    delivered_blocks: int = None    # blocks in the delivered payload, all sent when None
    scored: int = None              # leading blocks whose bits must be right, all when None
    skipped: int = 0                # leading blocks left out of the scored ones
    label: str = ""


class Stream(Scenario):
    """A scenario whose noise is set by a named level and rate, with extra transmitters.

    An extra transmitter sits on a receiver channel's frequency at another level, so one
    channel can carry bursts of different power.
    """

    def __init__(self, rng, ebn0_db, level_dbfs, rate):
        super().__init__(rng, ebn0_db)
        self.reference = (level_dbfs, rate)
        self.sources = {}
        self.sent = []

    def transmitter(self, ch, level_dbfs):
        own = self.channels[ch]
        if level_dbfs is None or level_dbfs == own.level_dbfs:
            return own
        key = (ch, level_dbfs)
        if key not in self.sources:
            self.sources[key] = Channel(own.freq_word, level_dbfs)
        return self.sources[key]

    def send(self, ch, cs, start, blocks, bits=None, level_dbfs=None, prefix=32, postamble=None,
             offset_hz=0.0, deep_fades=(), **intent):
        fmt = tx.BurstFormat(cs.symbol_rate, cs.rows, cs.cols, blocks, cs.sync,
                             postamble or cs.postamble, prefix_length=prefix)
        if bits is None:
            bits = self.rng.integers(0, 2, fmt.payload_bits, dtype=np.uint8)
        burst = tx.build_burst(fmt, bits)
        placement = BurstPlacement(burst, start + self.rng.uniform(0, 1),
                                   carrier_offset_hz=offset_hz,
                                   phase=self.rng.uniform(-np.pi, np.pi),
                                   deep_fades=list(deep_fades))
        self.transmitter(ch, level_dbfs).bursts.append(placement)
        end = start + (burst.length + 1) * tx.samples_per_symbol(cs.symbol_rate)
        self.last_sample = max(self.last_sample, end)
        self.sent.append(Sent(ch, start, end, burst, **intent))
        return end

    def synthesize(self):
        order = [self.channels[ch] for ch in sorted(self.channels)] + list(self.sources.values())
        level, rate = self.reference
        samples, _ = synthesize(self.last_sample + TAIL, order, self.rng,
                                noise_power=noise_variance(level, rate, self.ebn0_db))
        return to_int16(samples).astype(np.int64)


@dataclasses.dataclass
class Case:
    builder: object
    builds: tuple = ("large", "small")
    options: str = ""        # harness options; review.mk splits the runs into CI and long
    seed: int = None         # a fixed seed in place of the run's
    draws: str = None        # the case whose random stream it draws, its own when None


def sps(rate):
    return tx.samples_per_symbol(rate)


# PLAN OF WHAT THE OUTPUT MUST CARRY

def delivered_index(results, sent, taken):
    """The model's delivered burst that belongs to a sent burst, or None."""
    opens = results[sent.channel].open_stamps
    late = 64 * sps(sent.burst.format.symbol_rate)
    for index, stamp in enumerate(opens):
        if (sent.channel, index) not in taken and sent.start <= stamp <= sent.end + late:
            taken.add((sent.channel, index))
            return index
    return None


def delivered_length(sent):
    fmt = sent.burst.format
    blocks = fmt.num_blocks if sent.delivered_blocks is None else sent.delivered_blocks
    return blocks * fmt.bits_per_block


def expected_bits(sent):
    fmt = sent.burst.format
    blocks = fmt.num_blocks if sent.scored is None else sent.scored
    return sent.burst.bits[sent.skipped * fmt.bits_per_block:blocks * fmt.bits_per_block]


def bit_errors(delivered, wanted):
    """Wrong bits among the scored ones, with every missing one counted as wrong."""
    count = min(delivered.size, wanted.size)
    return int(np.count_nonzero(delivered[:count] != wanted[:count])) + int(wanted.size - count)


def write_plan(directory, stream, results):
    """review.json: each sent burst, its delivered index and the bits it must carry."""
    taken = set()
    entries = []
    for number, sent in enumerate(stream.sent):
        index = delivered_index(results, sent, taken)
        wanted = expected_bits(sent)
        skip = sent.skipped * sent.burst.format.bits_per_block
        entry = {"channel": sent.channel, "sent": number, "label": sent.label,
                 "mode": sent.mode, "cause": sent.cause, "delivered": index,
                 "length": delivered_length(sent), "skip": skip,
                 "bits": "".join(str(int(b)) for b in wanted)}
        if index is None:
            model = "missed"
        else:
            words = results[sent.channel].bursts[index]
            cause = results[sent.channel].causes[index]
            bits = payload_bits(words)[skip:]
            model = "%s, %d bits, %d of %d scored bits wrong" % (
                CAUSE_NAMES[cause], bits.size, bit_errors(bits, wanted), wanted.size)
        entry["model"] = model
        entries.append(entry)
        print("model: channel %d sent %d (%s): %s" % (sent.channel, number, sent.label, model))
    with open(os.path.join(directory, "review.json"), "w") as out:
        json.dump(entries, out, indent=1)


# S3: CONSTANT DATA, THEN RANDOM DATA

def constant_run(rng):
    """Four 16 x 16 blocks of all-zero bits (1,024 symbols of one phase), then a random block.

    At 14 dB a loop that votes on the noise of the timing wave walks about a symbol away
    and the random block fails, while at 20 dB it still decodes.
    """
    rate = 9600
    stream = Stream(rng, 14.0, -20.0, rate)
    cs = stream.channel_set(0, rate, 45000.0, -20.0, rows=16, cols=16, max_blocks=6)
    stream.command(0, 0, "COMMIT", cs)
    block_bits = 2 * (16 * 16 - 2)
    bits = np.concatenate([np.zeros(4 * block_bits, dtype=np.uint8),
                           rng.integers(0, 2, block_bits, dtype=np.uint8)])
    stream.send(0, cs, 1500, 5, bits=bits, offset_hz=rate / 16.0, label="zeros then random")
    return stream, [], 0


# S4: STRONG BURST, THEN A WEAK ONE AT THE OPPOSITE OFFSET

def weak_after_strong(gap_symbols):
    """The gap runs from the strong burst's last symbol to the weak burst's first, and the
    pulse tails take 16 symbols of it."""
    def build(rng):
        rate = 9600
        strong, weak = -18.0, -38.0
        stream = Stream(rng, 20.0, weak, rate)
        cs = stream.channel_set(0, rate, -52000.0, weak, rows=8, cols=8, max_blocks=4)
        stream.command(0, 0, "COMMIT", cs)
        end = stream.send(0, cs, 1500, 2, level_dbfs=strong, offset_hz=rate / 8.0,
                          label="strong at +Rs/8")
        stream.send(0, cs, end + gap_symbols * sps(rate), 2, offset_hz=-rate / 8.0,
                    label="20 dB weaker at -Rs/8, %d symbols later" % gap_symbols)
        return stream, [], 0
    return build


# S5: SLOW LIVE SINK

def slow_sink(rng):
    """Two long bursts close together, and a third channel's short bursts right after."""
    rate = 9600
    stream = Stream(rng, 25.0, -24.0, rate)
    centres = {0: -40000.0, 1: 0.0, 2: 40000.0}
    long_sets = {}
    for ch in (0, 2):
        long_sets[ch] = stream.channel_set(ch, rate, centres[ch], -24.0, rows=16, cols=16,
                                           max_blocks=4, sync_len=32)
        stream.command(ch, 0, "COMMIT", long_sets[ch])
    short = stream.channel_set(1, rate, centres[1], -24.0, rows=4, cols=4, max_blocks=1,
                               post_len=12, post_win=2)
    stream.command(1, 0, "COMMIT", short)

    end0 = stream.send(0, long_sets[0], 1500, 4, label="long burst")
    end2 = stream.send(2, long_sets[2], 1500 + 5 * sps(rate), 4, label="long burst")
    length = (32 + 16 + 16 + 12 + 1) * sps(rate)
    start = max(end0, end2) - length + 3 * sps(rate)
    for number in range(3):
        end = stream.send(1, short, start, 1, label="short burst %d" % number)
        start = end + 1200
    return stream, [], 0


# R1: SOFT-VALUE RANGE

def soft_range(level_dbfs):
    def build(rng):
        rate = 9600
        stream = Stream(rng, 30.0, level_dbfs, rate)
        cs = stream.channel_set(0, rate, 20000.0, level_dbfs, rows=8, cols=8, max_blocks=2)
        stream.command(0, 0, "COMMIT", cs)
        stream.send(0, cs, 1500, 2, offset_hz=rate / 16.0, label="%g dBFS" % level_dbfs)
        return stream, [], 0
    return build


# R2: SHORTEST BLOCK FOR THE LONGEST POSTAMBLE AND WINDOW

def post_window(rng):
    """R x C = L_post + W = 36 at 4,800 sym/s, after a refused set with R x C = 35."""
    rate = 4800
    stream = Stream(rng, 25.0, -20.0, rate)
    cs = stream.channel_set(2, rate, -30000.0, -20.0, rows=6, cols=6, max_blocks=3,
                            post_len=32, post_win=4, sync_len=32)
    stream.command(2, 400, "COMMIT", cs)
    end = stream.send(2, cs, 2000, 2, label="two blocks")
    stream.send(2, cs, end + 1500, 3, label="MAX_BLOCKS blocks")

    short = shadow.from_channel_set(variant(cs, rows=5, cols=7))
    base = CHANNEL_BASE + 0x80 * 2
    extra = [(200, "W", base + 4 * n, word, 0) for n, word in enumerate(shadow.to_words(short))]
    extra.append((200, "W", COMMAND, 2 | COMMIT_BIT, 1))
    return stream, extra, 1


# R8: FULL-LENGTH BURSTS ON EVERY CHANNEL, POOL FILLED BY QUOTAS

FULL_SHAPES = (    # rows, cols, MAX_BLOCKS; status and payload words 16, 17 or 15
    (4, 4, 17), (3, 6, 16), (16, 1, 16), (2, 8, 18),
    (5, 4, 14), (1, 16, 16), (4, 5, 13), (8, 4, 8),
)
POOL_QUOTAS = (33, 33, 16, 16, 10, 10, 5, 5)


def shape_for_quota(pages, post_len, post_win):
    for max_blocks in range(1, 33):
        for rows in range(16, 0, -1):
            for cols in range(16, 0, -1):
                length = rows * cols
                if length < max(16, post_len + post_win):
                    continue
                fields = {"ENABLE": 1, "ROWS": rows, "COLS": cols, "MAX_BLOCKS": max_blocks}
                if shadow.quota(fields) == pages:
                    return rows, cols, max_blocks
    raise ScenarioError("no shape gives %d pages" % pages)


def full_bursts(rng):
    rate = 4800
    stream = Stream(rng, 25.0, -28.0, rate)
    sets = {}
    for ch, (rows, cols, max_blocks) in enumerate(FULL_SHAPES):
        centre = (ch - 3.5) * 2.5 * rate
        sets[ch] = stream.channel_set(ch, rate, centre, -28.0, rows=rows, cols=cols,
                                      max_blocks=max_blocks, post_len=12, post_win=2)
        stream.command(ch, 0, "COMMIT", sets[ch])
        stream.send(ch, sets[ch], 1500 + 700 * ch, max_blocks, label="full length")

    # grow every quota until the pool is exactly full, then ask one page more
    t = stream.last_sample + 1500
    refused_at = t + 1200 * len(POOL_QUOTAS) + 3000
    stream.last_sample = refused_at + 3000
    freeze(stream)
    for ch, pages in enumerate(POOL_QUOTAS):
        rows, cols, max_blocks = shape_for_quota(pages, 12, 2)
        grown = variant(sets[ch], rows=rows, cols=cols, max_blocks=max_blocks)
        if not try_command(stream, ch, t, "COMMIT", grown, horizon=4000):
            raise ScenarioError("channel %d refused its grown set" % ch)
        sets[ch] = grown
        t += 1200
    rows, cols, max_blocks = shape_for_quota(POOL_QUOTAS[7] + 1, 12, 2)
    over = shadow.from_channel_set(variant(sets[7], rows=rows, cols=cols, max_blocks=max_blocks))
    base = CHANNEL_BASE + 0x80 * 7
    extra = [(refused_at, "W", base + 4 * n, word, 0)
             for n, word in enumerate(shadow.to_words(over))]
    extra.append((refused_at, "W", COMMAND, 7 | COMMIT_BIT, 1))
    return stream, extra, 1


# CORNER CASES OF THE REQUIREMENTS

def fade_preamble(rng):
    """30 dB fades of 100 symbols: inside a long prefix, from the prefix over the sync word,
    and from inside the sync word; then a clean burst."""
    rate = 9600
    stream = Stream(rng, 25.0, -20.0, rate)
    cs = stream.channel_set(0, rate, 70000.0, -20.0, rows=8, cols=8, max_blocks=3)
    stream.command(0, 0, "COMMIT", cs)
    fade = 30.0
    end = stream.send(0, cs, 1500, 2, prefix=160, deep_fades=[DeepFade(20, 100, fade)],
                      label="fade ends 40 symbols before the sync word")
    end = stream.send(0, cs, end + 1500, 2, deep_fades=[DeepFade(16, 100, fade)],
                      mode="observe", label="fade from the prefix over the sync word")
    end = stream.send(0, cs, end + 1500, 2, deep_fades=[DeepFade(40, 100, fade)],
                      mode="observe", label="fade from inside the sync word")
    stream.send(0, cs, end + 1500, 2, label="clean burst after")
    return stream, [], 0


def fade_sync(rng):
    """30 dB fades of 100 symbols from the 7th, 10th, 13th and 16th symbol of the sync word, in
    bursts of four 64-symbol blocks, then a clean burst.

    A burst may be missed. One that opens must end NORMAL with its last two blocks right, the
    blocks sent entirely from 20 symbols after the fade's end.
    """
    rate = 9600
    stream = Stream(rng, 11.0, -20.0, rate)
    cs = stream.channel_set(0, rate, -60000.0, -20.0, rows=8, cols=8, max_blocks=4)
    stream.command(0, 0, "COMMIT", cs)
    end = 0
    for into in (6, 9, 12, 15):
        end = stream.send(0, cs, end + 1500, 4, deep_fades=[DeepFade(32 + into, 100, 30.0)],
                          mode="either", skipped=2,
                          label="fade from sync symbol %d of 16" % (into + 1))
    stream.send(0, cs, end + 1500, 2, label="clean burst after")
    return stream, [], 0


def no_postamble(rng):
    """A burst that stops after MAX_BLOCKS blocks, and one whose data runs past them."""
    rate = 9600
    stream = Stream(rng, 25.0, -20.0, rate)
    cs = stream.channel_set(0, rate, -90000.0, -20.0, rows=8, cols=8, max_blocks=2)
    stream.command(0, 0, "COMMIT", cs)
    silent = DeepFade(32 + 16 + 2 * 64, 40, 80.0)
    end = stream.send(0, cs, 1500, 2, deep_fades=[silent], cause=NO_POSTAMBLE,
                      label="postamble absent")
    end = stream.send(0, cs, end + 1500, 3, postamble=tx.random_word(rng, 16),
                      cause=NO_POSTAMBLE, delivered_blocks=2, scored=2,
                      label="data past MAX_BLOCKS")
    stream.send(0, cs, end + 1500, 2, label="normal burst after")
    return stream, [], 0


def lost_burst(rng):
    """A 30 dB fade of 260 symbols from inside the third block, with FADE_LIMIT 200.

    Erased symbols still fill blocks until the limit, so the LOST burst carries five blocks
    and only the first two are scored.
    """
    rate = 9600
    stream = Stream(rng, 25.0, -20.0, rate)
    cs = stream.channel_set(0, rate, 100000.0, -20.0, rows=8, cols=8, max_blocks=6,
                            fade_limit=200)
    stream.command(0, 0, "COMMIT", cs)
    start_symbol = 32 + 16 + 2 * 64 + 10
    end = stream.send(0, cs, 1500, 6, deep_fades=[DeepFade(start_symbol, 260, 30.0)],
                      cause=LOST, delivered_blocks=5, scored=2,
                      label="faded for 260 symbols")
    stream.send(0, cs, end + 1500, 2, label="normal burst after")
    return stream, [], 0


def adjacent(rate):
    """A weak channel between two channels 20 dB stronger at 2.5 times the rate, which send
    without a break over both of its bursts. Every bit of the weak channel must be right."""
    def build(rng):
        weak, strong = -38.0, -18.0
        stream = Stream(rng, ADJACENT_EBN0_DB, weak, rate)
        centre = 50000.0 if rate < 9600 else 20000.0
        spacing = 2.5 * rate
        cs = stream.channel_set(0, rate, centre, weak, rows=8, cols=8, max_blocks=2)
        stream.command(0, 0, "COMMIT", cs)
        for ch, side in ((1, 1.0), (2, -1.0)):
            neighbour = stream.channel_set(ch, rate, centre + side * spacing, strong, rows=8,
                                           cols=8, max_blocks=8)
            stream.command(ch, 0, "COMMIT", neighbour)
            stream.send(ch, neighbour, 1500 + 10 * ch * sps(rate), 8,
                        offset_hz=-side * rate / 8.0, label="strong neighbour")
        end = stream.send(0, cs, 1500 + 40 * sps(rate), 2, offset_hz=rate / 16.0,
                          label="weak channel")
        stream.send(0, cs, end + 40 * sps(rate), 2, offset_hz=-rate / 16.0, label="weak channel")
        return stream, [], 0
    return build


def adjacent_mixed(rng):
    """A weak 2,400 sym/s channel with 9,600 and 4,800 sym/s neighbours 20 dB stronger, each
    at 2.5 times the larger rate of the pair."""
    weak, strong = -38.0, -18.0
    stream = Stream(rng, 16.0, weak, 2400)
    centre = -30000.0
    cs = stream.channel_set(0, 2400, centre, weak, rows=8, cols=8, max_blocks=2)
    stream.command(0, 0, "COMMIT", cs)
    for ch, rate, side in ((1, 9600, 1.0), (2, 4800, -1.0)):
        neighbour = stream.channel_set(ch, rate, centre + side * 2.5 * rate, strong, rows=16,
                                       cols=16, max_blocks=4)
        stream.command(ch, 0, "COMMIT", neighbour)
        blocks = 3 if rate == 9600 else 2
        start = 1500
        while start < 1500 + 240 * sps(2400):
            start = stream.send(ch, neighbour, start, blocks, offset_hz=-side * rate / 8.0,
                                label="strong neighbour") + 20 * sps(rate)
    stream.send(0, cs, 1500 + 20 * sps(2400), 2, offset_hz=2400 / 16.0, mode="measure",
                label="weak channel")
    return stream, [], 0


def doppler(rate):
    def build(rng):
        stream = Stream(rng, 16.0, -20.0, rate)
        cs = stream.channel_set(0, rate, -20000.0, -20.0, rows=8, cols=8, max_blocks=2)
        stream.command(0, 0, "COMMIT", cs)
        end = stream.send(0, cs, 1500, 1, offset_hz=rate / 8.0, mode="measure",
                          label="+Rs/8")
        stream.send(0, cs, end + 40 * sps(rate), 1, offset_hz=-rate / 8.0, mode="measure",
                    label="-Rs/8")
        return stream, [], 0
    return build


CASES = {
    "constant_run": Case(constant_run),
    "weak_after_strong": Case(weak_after_strong(40)),
    "weak_after_strong_close": Case(weak_after_strong(24)),
    "weak_after_strong_close_36": Case(weak_after_strong(24), seed=36,
                                       draws="weak_after_strong_close"),
    "slow_sink": Case(slow_sink, options="+ready=25"),
    "level_m40": Case(soft_range(-40.0)),
    "level_m30": Case(soft_range(-30.0)),
    "level_m20": Case(soft_range(-20.0)),
    "level_m10": Case(soft_range(-10.0)),
    "level_m3": Case(soft_range(-3.0)),
    "post_window": Case(post_window),
    "full_bursts": Case(full_bursts, ("small",), "+ready=100"),
    "fade_preamble": Case(fade_preamble),
    "fade_sync": Case(fade_sync),
    "no_postamble": Case(no_postamble),
    "lost_burst": Case(lost_burst),
    "adjacent_2400": Case(adjacent(2400)),
    "adjacent_4800": Case(adjacent(4800)),
    "adjacent_9600": Case(adjacent(9600)),
    "adjacent_mixed": Case(adjacent_mixed),
    "doppler_2400": Case(doppler(2400)),
    "doppler_4800": Case(doppler(4800)),
    "doppler_9600": Case(doppler(9600)),
}


# GENERATION

def generate(name, case, out, seed):
    if case.seed is not None:
        seed = case.seed
    stream, extra, refused = case.builder(case_rng(seed, case.draws or name))
    if "samples" not in vars(stream):
        freeze(stream)
    directory = os.path.join(out, name)
    run = Run("", stream, extra=extra, refused_commands=refused)
    results = write_run(directory, run, dataclasses.replace(case, options=" ".join(
        [DRAIN, "+ready=50", case.options]).strip()))
    for ch in sorted(results):
        causes = " ".join(CAUSE_NAMES[c] for c in results[ch].causes) or "none"
        print("model: channel %d ends %s" % (ch, causes))
    write_plan(directory, stream, results)


# CHECK OF A RUN AGAINST THE TRANSMITTED BITS

def read_dump(path):
    bursts = {}
    channel = None
    current = []
    with open(path) as lines:
        for line in lines:
            line = line.strip()
            if line.startswith("# channel"):
                channel = int(line.split()[2])
                current = []
                bursts.setdefault(channel, []).append(current)
            elif line:
                data, user, last = (int(v) for v in line.split())
                current.append((data, user, last))
    return bursts


def check(directory, dump):
    with open(os.path.join(directory, "review.json")) as plan:
        entries = json.load(plan)
    if not entries:
        print("ERROR: the case plans no burst")
        return 1
    bursts = read_dump(dump)
    failures = 0
    for entry in entries:
        ch = entry["channel"]
        wanted = np.array([int(c) for c in entry["bits"]], dtype=np.uint8)
        index = entry["delivered"]
        got = bursts.get(ch, [])
        head = "channel %d sent %d (%s)" % (ch, entry["sent"], entry["label"])
        missed = index is None or index >= len(got)
        if missed:
            errors = wanted.size
            length = 0
            line = "%s: not delivered, %d of %d scored bits missing" % (head, errors, wanted.size)
            cause = None
        else:
            words = got[index]
            cause = (words[0][0] >> 22) & 3
            bits = payload_bits(words)
            errors = bit_errors(bits[entry.get("skip", 0):], wanted)
            length = bits.size
            line = "%s: delivered as burst %d, %s, %d bits, %d of %d scored bits wrong" % (
                head, index, CAUSE_NAMES[cause], length, errors, wanted.size)
        if entry["mode"] == "measure":
            print("MEASURED %s" % line)
        elif entry["mode"] == "observe":
            print("OBSERVED %s" % line)
        elif entry["mode"] == "either" and index is None:
            print("%s, as in the model, which the case allows" % line)
        else:
            bad = errors != 0 or cause != entry["cause"] or length != entry["length"]
            if bad:
                failures += 1
                print("ERROR: %s, built to end %s with %d bits, every scored bit right" % (
                    line, CAUSE_NAMES[entry["cause"]], entry["length"]))
            else:
                print(line)
    if failures:
        print("CHECK FAILED: %d sent bursts not delivered as built" % failures)
        return 1
    print("CHECK PASSED")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the review and corner-case scenarios, "
                                                 "or check a run against the transmitted bits.")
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
