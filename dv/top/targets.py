import argparse
import json
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, HERE)

from rdm_model import ber, channel, config, float_rx, tx  # noqa: E402
from rdm_model.ber import Score, score  # noqa: E402
from rdm_model.channel import BurstPlacement, DeepFade, Fading  # noqa: E402
from rdm_model.fixed import channel_rx, shadow  # noqa: E402
from rdm_model.fixed.frm import CAUSE_NAMES, NORMAL  # noqa: E402
from review import Stream, read_dump  # noqa: E402
from scenarios import BANKS, Case, Run, case_rng, freeze, model_run, payload_bits, write_run  # noqa: E402

# TEST CONDITIONS
RATE = 9600
LEVEL_DBFS = -20.0
EBN0_DB = 11.0
GAP_SYMBOLS = 40
ROWS, COLS, BLOCKS = 16, 8, 4
PAYLOAD_START = 32 + 24
FADE_DEPTH_DB = 30.0
FADE_SYMBOLS = 100
RECOVERY_SYMBOLS = 20

BER_TARGET = 1e-3
ADJACENT_RATIO = 1.5
DETECT_TARGET = 0.99
FALSE_ALARM_TARGET = 1e-4
FIXED_BOUND_DB = 0.3

# Six channels 100 kHz apart share the large build's rate budget at a sample spacing of 25
# cycles, which the small build needs for one channel. At that distance no channel sees
# another through its filter, and their sum stays 12 dB below full scale.
WIDE_CENTRES = tuple(-250000.0 + 100000.0 * ch for ch in range(6))
ONE_CENTRE = (30000.0,)

OPTIONS = "+ready=50 +drain=40000"


def sps():
    return tx.samples_per_symbol(RATE)


def receiver_set(stream, ch, hertz):
    """The receiver set of the test conditions."""
    nominal = config.nominal_power(LEVEL_DBFS)
    return stream.channel_set(ch, RATE, hertz, LEVEL_DBFS, rows=ROWS, cols=COLS,
                              max_blocks=BLOCKS, sync_len=24, sync_thr=10, post_len=16,
                              post_thr=10, post_win=2, det_thr=int(nominal / 4),
                              fade_thr=int(nominal / 8), acq_step=2, n_track=4, n_max=64,
                              fade_step=8, fade_limit=200)


# STIMULUS

class Train(Stream):
    """Bursts of the test conditions, one after another on every channel."""

    def __init__(self, rng, ebn0_db, centres):
        super().__init__(rng, ebn0_db, LEVEL_DBFS, RATE)
        self.sets = {}
        for ch, hertz in enumerate(centres):
            self.sets[ch] = receiver_set(self, ch, hertz)
            self.command(ch, 0, "COMMIT", self.sets[ch])
        self.next_start = GAP_SYMBOLS * sps()
        self.plan = {ch: [] for ch in self.sets}

    def add(self, fading, fades=None, entries=None):
        """One burst on each channel of entries (plan fields per channel), or on every one."""
        length = 0
        for ch in self.sets if entries is None else entries:
            cs = self.sets[ch]
            fmt = tx.BurstFormat(RATE, cs.rows, cs.cols, cs.max_blocks, cs.sync, cs.postamble)
            burst = tx.random_burst(fmt, self.rng)
            start = self.next_start + self.rng.uniform(0, sps())
            self.channels[ch].bursts.append(BurstPlacement(
                burst, start, carrier_offset_hz=RATE / 16.0,
                phase=self.rng.uniform(-np.pi, np.pi), fading=Fading(RATE) if fading else None,
                deep_fades=(fades or {}).get(ch, [])))
            self.plan[ch].append(dict((entries or {}).get(ch, {}),
                                      bits="".join(str(int(b)) for b in burst.bits)))
            length = burst.length
        self.next_start += (length + GAP_SYMBOLS) * sps()
        self.last_sample = int(self.next_start)


def fading_train(rng, ebn0_db, rounds, centres):
    train = Train(rng, ebn0_db, centres)
    for _ in range(rounds):
        train.add(fading=True)
    return train


def noise_train(rng, symbols, centres):
    """Noise alone at the noise power of the target point."""
    train = Train(rng, EBN0_DB, centres)
    train.last_sample = symbols * sps()
    return train


def fade_train(rng, lags, centres):
    """Bursts without fading, each with a 30 dB fade of 100 symbols in its payload that ends
    a lag in symbols before block 2 starts. Blocks 2 and 3 are scored. Lags are spread over
    the channels and rounds."""
    train = Train(rng, EBN0_DB, centres)
    for first in range(0, len(lags), len(centres)):
        fades = {}
        entries = {}
        for ch, lag in enumerate(lags[first:first + len(centres)]):
            end = PAYLOAD_START + 2 * ROWS * COLS - lag
            fades[ch] = [DeepFade(end - FADE_SYMBOLS, FADE_SYMBOLS, FADE_DEPTH_DB)]
            entries[ch] = {"lag": lag, "score_from_block": 2}
        train.add(False, fades, entries)
    return train


def level_drop_train(rng, depth_db, rounds, centres):
    """Bursts at high SNR without fading whose level falls by depth_db from the last block
    on, through the postamble."""
    train = Train(rng, 20.0, centres)
    start = PAYLOAD_START + (BLOCKS - 1) * ROWS * COLS
    for _ in range(rounds):
        train.add(False, {ch: [DeepFade(start, 200, depth_db)] for ch in train.sets})
    return train


def float_bursts(train, ch):
    """The floating-point receiver on the same input samples, from the restart sample."""
    samples = train.samples[1:]
    cs = train.sets[ch]
    cs.coefficients = BANKS[cs.bank]
    rx = float_rx.receive(samples[:, 0] + 1j * samples[:, 1], cs)
    return [{"cause": int(b.cause), "bits": "".join(str(int(v)) for v in b.bits)}
            for b in rx.bursts]


# CASES
# name: (builder, builds, measured by the float receiver too)
FULL_POINTS = (9, 10, 11, 12, 13, 14, 15)
CASES = {"ber_%d" % p: (lambda rng, p=p: fading_train(rng, float(p), 4, WIDE_CENTRES),
                        ("large",), True) for p in FULL_POINTS}
CASES.update({
    "detect": (lambda rng: fading_train(rng, EBN0_DB, 50, WIDE_CENTRES), ("large",), False),
    "noise": (lambda rng: noise_train(rng, 16700, WIDE_CENTRES), ("large",), False),
    "fade": (lambda rng: fade_train(rng, list(range(0, 36, 2)), WIDE_CENTRES), ("large",),
             False),
    "ber_short": (lambda rng: fading_train(rng, 20.0, 4, ONE_CENTRE), ("large", "small"), True),
    "noise_short": (lambda rng: noise_train(rng, 4000, ONE_CENTRE), ("large", "small"), False),
    "fade_short": (lambda rng: fade_train(rng, [RECOVERY_SYMBOLS] * 2, ONE_CENTRE),
                   ("large", "small"), False),
    "level_drop_short": (lambda rng: level_drop_train(rng, 8.0, 2, ONE_CENTRE),
                         ("large", "small"), True),
})


def case_seed(name):
    """The points of one curve share their draws, so they see the same noise."""
    return "ber" if name.startswith("ber_") and name != "ber_short" else name


def generate(name, out, seed):
    builder, builds, with_float = CASES[name]
    train = builder(case_rng(seed, case_seed(name)))
    freeze(train)
    directory = os.path.join(out, name)
    results = write_run(directory, Run("", train), Case(None, builds, "", OPTIONS))
    plan = {"case": name, "seed": seed, "ebn0_db": train.ebn0_db,
            "sent": {str(ch): entries for ch, entries in train.plan.items()}}
    if not any(train.plan.values()):
        plan["symbols"] = {str(ch): len(model_run(train, ch, trace=True).symbols)
                           for ch in train.sets}
    if with_float:
        plan["float"] = {str(ch): float_bursts(train, ch) for ch in train.sets}
    with open(os.path.join(directory, "plan.json"), "w") as out_file:
        json.dump(plan, out_file)
    for ch in sorted(results):
        print("%s channel %d: %d bursts sent, the bit-exact model delivers %s" % (
            name, ch, len(train.plan[ch]),
            " ".join(CAUSE_NAMES[c] for c in results[ch].causes) or "none"))


# SCORING

def bits_of(text):
    return np.array([int(c) for c in text], dtype=np.uint8)


class Folder:
    """A finished run: its plan, the design's bursts per channel and the harness verdict."""

    def __init__(self, directory):
        with open(os.path.join(directory, "plan.json")) as plan_file:
            self.plan = json.load(plan_file)
        with open(os.path.join(directory, "harness.status")) as status:
            self.equal = status.read().strip() == "0"
        self.words = read_dump(os.path.join(directory, "received.txt"))
        self.name = self.plan["case"]
        self.channels = sorted(int(ch) for ch in self.plan["sent"])

    def sent(self, ch):
        return [bits_of(entry["bits"]) for entry in self.plan["sent"][str(ch)]]

    def design(self, ch):
        return [payload_bits(words) for words in self.words.get(ch, [])]

    def causes(self, ch):
        return [(words[0][0] >> 22) & 3 for words in self.words.get(ch, [])]

    def floating(self, ch):
        return [bits_of(b["bits"]) for b in self.plan["float"][str(ch)]]

    def score(self, floating=False):
        """The shared score over every channel, and the count of bursts delivered."""
        total = Score()
        delivered = 0
        for ch in self.channels:
            bursts = self.floating(ch) if floating else self.design(ch)
            total.add(score(self.sent(ch), bursts))
            delivered += len(bursts)
        return total, delivered

    def equality(self):
        return "%s seed %d: the design's bursts %s the bit-exact model's" % (
            self.name, self.plan["seed"], "equal" if self.equal else "DIFFER FROM")


def describe(result, delivered):
    return ("%d of %d bursts detected, %d others delivered; BER %.2e (%d errors in %d bits of "
            "detected bursts), %.2e with missed bursts" % (
                result.detected, result.bursts, delivered - result.detected, result.ber,
                result.errors, result.bits, result.ber_with_missed))


def causes_line(folders):
    counts = [0] * len(CAUSE_NAMES)
    for folder in folders:
        for ch in folder.channels:
            for cause in folder.causes(ch):
                counts[cause] += 1
    return "end causes of the design's bursts: " + ", ".join(
        "%d %s" % (count, name) for count, name in zip(counts, CAUSE_NAMES))


def report(lines, met):
    for line in lines:
        print(line)
    print("TARGET MET" if met else "TARGET MISSED")
    print("TEST PASSED" if met else "TEST FAILED")
    return 0 if met else 1


def target_ber(folders, short):
    total = Score()
    delivered = 0
    lines = []
    for folder in folders:
        part, count = folder.score()
        total.add(part)
        delivered += count
        lines += ["%s at %.1f dB: %s" % (folder.name, folder.plan["ebn0_db"],
                                         describe(part, count)), folder.equality()]
    equal = all(folder.equal for folder in folders)
    if short:
        same = all(len(folder.design(ch)) == len(folder.floating(ch)) and all(
            np.array_equal(a, b) for a, b in zip(folder.design(ch), folder.floating(ch)))
            for folder in folders for ch in folder.channels)
        lines.append("float receiver: %s; its decoded bits %s the design's" % (
            describe(*folders[0].score(floating=True)), "equal" if same else "DIFFER FROM"))
        normal = all(cause == NORMAL for folder in folders for ch in folder.channels
                     for cause in folder.causes(ch))
        met = (same and normal and total.errors == 0
               and total.detected == total.bursts == delivered)
    else:
        lines.append("BER %.2e over detected bursts (target %.0e), %.2e with missed bursts, "
                     "%d bits sent" % (total.ber, BER_TARGET, total.ber_with_missed,
                                       total.bits + total.missed_bits))
        met = total.bits + total.missed_bits >= 20000 and total.ber <= BER_TARGET
    lines.append(causes_line(folders))
    return report(lines, equal and met)


def target_detect(folders):
    total = Score()
    lines = []
    for folder in folders:
        part, count = folder.score()
        total.add(part)
        lines += ["%s: %s" % (folder.name, describe(part, count)), folder.equality()]
    rate = total.detected / total.bursts if total.bursts else 0.0
    lines.append("preamble detection %.4f (%d of %d, target %.2f)"
                 % (rate, total.detected, total.bursts, DETECT_TARGET))
    lines.append(causes_line(folders))
    equal = all(folder.equal for folder in folders)
    return report(lines, equal and total.bursts >= 300 and rate >= DETECT_TARGET)


def target_false_alarm(folders, short):
    opened = symbols = 0
    lines = []
    for folder in folders:
        for ch in folder.channels:
            count = len(folder.words.get(ch, []))
            emitted = folder.plan["symbols"][str(ch)]
            opened += count
            symbols += emitted
            lines.append("%s channel %d: %d bursts opened in %d symbols of noise" % (
                folder.name, ch, count, emitted))
        lines.append(folder.equality())
    rate = opened / symbols if symbols else float("nan")
    lines.append("false alarms %.2e per symbol (%d in %d, target %.0e)"
                 % (rate, opened, symbols, FALSE_ALARM_TARGET))
    enough = symbols >= (4000 if short else 100000)
    equal = all(folder.equal for folder in folders)
    return report(lines, equal and enough and rate <= FALSE_ALARM_TARGET)


def sent_symbol(block, t):
    """Burst symbol at which decoded symbol t of a payload block was sent."""
    row, col = divmod(t, COLS)
    return PAYLOAD_START + block * ROWS * COLS + col * ROWS + row


def fade_tags(words, fade_start, fade_end):
    """Fade tags of the payload words against where their symbols were sent.

    A word must be tagged when it holds a symbol sent 16 symbols or more into the fade, which
    covers the FIR's spread of the fade edge and the radiometer's fall. A word whose symbols
    were all sent at least 8 symbols before the fade or 20 after it must not be tagged.
    Returns the faults found."""
    per_block = ROWS * COLS - 2
    faults = []
    for number, (_, user, _) in enumerate(words[1:]):
        sent = [sent_symbol(*divmod(s, per_block))
                for s in range(16 * number, min(16 * number + 16, BLOCKS * per_block))]
        tagged = bool(user >> 9 & 1)
        inside = any(fade_start + 16 <= k < fade_end for k in sent)
        clear = all(k < fade_start - 8 or k >= fade_end + RECOVERY_SYMBOLS for k in sent)
        if inside and not tagged:
            faults.append("word %d holds symbols sent in the fade but has no fade tag" % number)
        if clear and tagged:
            faults.append("word %d was sent clear of the fade but has the fade tag" % number)
    return faults


def target_fade(folders, short):
    """Recovery is the smallest lag from which every tried lag decodes its scored blocks
    without error, in a burst that ends NORMAL."""
    lines = []
    per_lag = []
    good = {}
    tag_faults = 0
    for folder in folders:
        lines.append(folder.equality())
        for ch in folder.channels:
            sent = folder.sent(ch)
            design = folder.design(ch)
            matches = score(sent, design).matches
            for entry, wanted, match in zip(folder.plan["sent"][str(ch)], sent, matches):
                lag = entry["lag"]
                skip = entry["score_from_block"] * wanted.size // BLOCKS
                if match is None:
                    per_lag.append((lag, "lag %d: burst not detected" % lag))
                    good[lag] = False
                    continue
                got = design[match]
                cause = folder.causes(ch)[match]
                scored = got[skip:wanted.size]
                errors = int(np.count_nonzero(scored != wanted[skip:skip + scored.size]))
                errors += wanted.size - skip - scored.size
                fade_end = PAYLOAD_START + entry["score_from_block"] * ROWS * COLS - lag
                words = folder.words[ch][match]
                faults = fade_tags(words, fade_end - FADE_SYMBOLS, fade_end)
                tag_faults += len(faults)
                per_lag.append((lag, "lag %d: %s, %d errors in %d scored bits, %d words of %d "
                                     "with the fade tag" % (
                                         lag, CAUSE_NAMES[cause], errors, wanted.size - skip,
                                         sum(user >> 9 & 1 for _, user, _ in words[1:]),
                                         len(words) - 1)))
                per_lag += [(lag, "lag %d: %s" % (lag, fault)) for fault in faults]
                good[lag] = good.get(lag, True) and cause == NORMAL and errors == 0
    lines += [text for _, text in sorted(per_lag, key=lambda item: item[0])]
    lags = sorted(good)
    recovered = None
    for lag in reversed(lags):
        if not good[lag]:
            break
        recovered = lag
    if recovered is None:
        lines.append("no tried lag recovers (lags %s)" % lags)
        met = False
    else:
        lines.append("decoded bits right from %d symbols after the fade ends (lags %d to %d "
                     "tried, target %d)" % (recovered, lags[0], lags[-1], RECOVERY_SYMBOLS))
        met = recovered <= RECOVERY_SYMBOLS
    lines.append("fade tags: %d faults" % tag_faults)
    if short:
        met = met and tag_faults == 0
    return report(lines, all(folder.equal for folder in folders) and met)


def crossing(points, level=BER_TARGET):
    """Eb/N0 at a BER from (dB, errors, bits), on log10(BER) with a floor of half an error."""
    values = [(db, math.log10(max(errors, 0.5) / bits)) for db, errors, bits in points]
    target = math.log10(level)
    for (db_a, a), (db_b, b) in zip(values, values[1:]):
        if a > target >= b:
            return db_a + (a - target) / (a - b) * (db_b - db_a)
    return None


def target_fixed(folders):
    """Eb/N0 at BER 1e-3 of the design and of the float receiver on the same samples."""
    design = []
    floating = []
    lines = []
    for folder in folders:
        ours = folder.score()
        theirs = folder.score(floating=True)
        design.append((folder.plan["ebn0_db"], ours[0].errors, ours[0].bits))
        floating.append((folder.plan["ebn0_db"], theirs[0].errors, theirs[0].bits))
        lines += ["%.1f dB design: %s" % (folder.plan["ebn0_db"], describe(*ours)),
                  "%.1f dB float:  %s" % (folder.plan["ebn0_db"], describe(*theirs)),
                  folder.equality()]
    design.sort()
    floating.sort()
    for level in (1e-2, BER_TARGET):
        ours = crossing(design, level)
        theirs = crossing(floating, level)
        if ours is None or theirs is None:
            lines.append("BER %.0e is not crossed between %.1f and %.1f dB by the %s" % (
                level, design[0][0], design[-1][0], " and the ".join(
                    name for name, x in (("design", ours), ("float receiver", theirs))
                    if x is None)))
        else:
            lines.append("BER %.0e at %.2f dB for the design and %.2f dB for the float "
                         "receiver, %.2f dB apart (bound %.1f dB at %.0e)" % (
                             level, ours, theirs, ours - theirs, FIXED_BOUND_DB, BER_TARGET))
    met = ours is not None and theirs is not None and ours - theirs <= FIXED_BOUND_DB
    return report(lines, all(folder.equal for folder in folders) and met)


# ADJACENT CHANNELS
# A weak channel between two neighbours 20 dB stronger at 2.5 Rs, on the same noise with and
# without the neighbours. Eb/N0 is where the bit-exact receiver gives the weak channel alone
# a BER near 1e-3 in AWGN.

WEAK_DBFS = -38.0
STRONG_DBFS = -18.0
ADJACENT_EBN0_DB = {2400: 8.25, 4800: 8.5, 9600: 8.5}
ADJACENT_BITS = 100000
SEGMENT_BURSTS = 20


def adjacent_centre(rate):
    return 50000.0 if rate < 9600 else 20000.0


def neighbour(rate, hertz, offset_hz, samples, rng):
    """One transmitter sending without a break for the whole segment."""
    sps = tx.samples_per_symbol(rate)
    fmt = tx.BurstFormat(rate, 16, 16, -(-samples // (256 * sps)) + 1, tx.random_word(rng, 16),
                         tx.random_word(rng, 16))
    burst = tx.random_burst(fmt, rng)
    placement = BurstPlacement(burst, -fmt.prefix_length * sps, carrier_offset_hz=offset_hz,
                               phase=rng.uniform(-np.pi, np.pi))
    return channel.Channel(tx.word_from_frequency(hertz), STRONG_DBFS, [placement])


def adjacent_segment(rate, ebn0_db, bursts, rng):
    """(weak channel, input alone, input with neighbours), both with the same noise."""
    fmt = ber.target_format(rate, 1)
    centre = adjacent_centre(rate)
    weak, count = ber.burst_train(fmt, bursts, rng, carrier_offset_hz=rate / 16.0,
                                  level_dbfs=WEAK_DBFS,
                                  freq_word=tx.word_from_frequency(centre))
    noise = channel.noise_variance(WEAK_DBFS, rate, ebn0_db)
    _, wanted = channel.synthesize(count, [weak], rng, noise_power=noise)
    others = [neighbour(rate, centre + side * 2.5 * rate, -side * rate / 8.0, count, rng)
              for side in (1.0, -1.0)]
    _, interference = channel.synthesize(count, others, rng)
    return fmt, weak, channel.quantize(wanted), channel.quantize(wanted + interference)


def weak_receiver(fmt, weak, samples, receiver):
    cs = ber.default_set(fmt, WEAK_DBFS, weak.freq_word)
    if receiver == "float":
        delivered = [b.bits for b in float_rx.receive(samples[1:], cs).bursts]
    else:
        result = channel_rx.run(channel.to_int16(samples),
                                [(0, "COMMIT", shadow.from_channel_set(cs))], BANKS)
        delivered = [payload_bits(words) for words in result.bursts]
    return score(ber.sent_bits(weak), delivered)


def target_adjacent(rate, bits, seed, receiver, ebn0_db=None):
    ebn0_db = ADJACENT_EBN0_DB[rate] if ebn0_db is None else ebn0_db
    fmt = ber.target_format(rate, 1)
    segments = -(-bits // (SEGMENT_BURSTS * fmt.payload_bits))
    alone, together = Score(), Score()
    for number in range(segments):
        rng = np.random.default_rng([seed, rate, number])
        fmt, weak, quiet, busy = adjacent_segment(rate, ebn0_db, SEGMENT_BURSTS, rng)
        alone.add(weak_receiver(fmt, weak, quiet, receiver))
        together.add(weak_receiver(fmt, weak, busy, receiver))
    alone_ber, together_ber = alone.ber_with_missed, together.ber_with_missed
    ratio = together_ber / alone_ber if alone_ber > 0 else float("inf")
    lines = ["%d sym/s, Eb/N0 %.2f dB, %s receiver, seed %d" % (rate, ebn0_db, receiver, seed),
             "alone: %d of %d bursts, %d errors in %d bits with missed bursts, BER %.2e" % (
                 alone.detected, alone.bursts, alone.errors + alone.missed_bits,
                 alone.bits + alone.missed_bits, alone_ber),
             "with neighbours 20 dB up at 2.5 Rs: %d of %d bursts, %d errors in %d bits, "
             "BER %.2e" % (together.detected, together.bursts,
                           together.errors + together.missed_bits,
                           together.bits + together.missed_bits, together_ber),
             "BER ratio %.2f (bound %.1f)" % (ratio, ADJACENT_RATIO)]
    counted = min(alone.bits + alone.missed_bits, together.bits + together.missed_bits)
    if counted < bits:
        lines.append("only %d bits were counted, %d are needed" % (counted, bits))
    return report(lines, counted >= bits and alone_ber > 0 and ratio <= ADJACENT_RATIO)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Receiver target cases and their scoring.")
    commands = parser.add_subparsers(dest="command", required=True)
    make = commands.add_parser("generate")
    make.add_argument("--case", required=True, choices=sorted(CASES))
    make.add_argument("--out", required=True)
    make.add_argument("--seed", type=int, default=1)
    judge = commands.add_parser("score")
    judge.add_argument("target", choices=("ber", "fixed", "detect", "false-alarm", "fade"))
    judge.add_argument("directories", nargs="+", help="case folders of finished runs")
    judge.add_argument("--short", action="store_true", help="the CI version of the target")
    near = commands.add_parser("adjacent", help="weak channel with strong neighbours, on the "
                                                "model's receivers")
    near.add_argument("--rate", type=int, required=True, choices=tx.SYMBOL_RATES)
    near.add_argument("--bits", type=int, default=ADJACENT_BITS)
    near.add_argument("--seed", type=int, default=1)
    near.add_argument("--ebn0", type=float, help="dB, the calibrated point when omitted")
    near.add_argument("--receiver", choices=("fixed", "float"), default="fixed")
    args = parser.parse_args(argv)

    if args.command == "adjacent":
        return target_adjacent(args.rate, args.bits, args.seed, args.receiver, args.ebn0)
    if args.command == "generate":
        generate(args.case, args.out, args.seed)
        return 0
    for directory in args.directories:
        for name in ("plan.json", "harness.status", "received.txt"):
            if not os.path.exists(os.path.join(directory, name)):
                print("ERROR: %s has no %s" % (directory, name))
                print("TEST FAILED")
                return 1
    folders = [Folder(directory) for directory in args.directories]
    if args.target == "ber":
        return target_ber(folders, args.short)
    if args.target == "fixed":
        return target_fixed(folders)
    if args.target == "detect":
        return target_detect(folders)
    if args.target == "false-alarm":
        return target_false_alarm(folders, args.short)
    return target_fade(folders, args.short)


if __name__ == "__main__":
    sys.exit(main())
