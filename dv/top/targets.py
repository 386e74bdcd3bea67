import argparse
import json
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, HERE)

from rdm_model import config, float_rx, tx  # noqa: E402
from rdm_model.channel import BurstPlacement, DeepFade, Fading  # noqa: E402
from rdm_model.fixed.frm import CAUSE_NAMES, NORMAL  # noqa: E402
from review import Stream, bit_errors, read_dump  # noqa: E402
from scenarios import (BANKS, Case, Run, case_rng, freeze, model_run,  # noqa: E402
                       payload_bits, write_run)

# TEST CONDITIONS
RATE = 9600
LEVEL_DBFS = -20.0
CENTRE_HZ = 30000.0
EBN0_DB = 11.0
GAP_SYMBOLS = 40
OPEN_WINDOW = 12            # symbols after the sent sync word in which the framer must open
ROWS, COLS, BLOCKS = 16, 8, 4
FADE_DEPTH_DB = 30.0
FADE_SYMBOLS = 100
RECOVERY_SYMBOLS = 20

BER_TARGET = 1e-3
DETECT_TARGET = 0.99
FALSE_ALARM_TARGET = 1e-4
FIXED_BOUND_DB = 0.3

OPTIONS = "+ready=50 +drain=40000"


def sps():
    return tx.samples_per_symbol(RATE)


def receiver_set(stream):
    """The receiver set of the test conditions on channel 0."""
    nominal = config.nominal_power(LEVEL_DBFS)
    return stream.channel_set(0, RATE, CENTRE_HZ, LEVEL_DBFS, rows=ROWS, cols=COLS,
                              max_blocks=BLOCKS, sync_len=24, sync_thr=10, post_len=16,
                              post_thr=10, post_win=2, det_thr=int(nominal / 4),
                              fade_thr=int(nominal / 8), acq_step=2, n_track=4, n_max=64,
                              fade_step=8, fade_limit=200)


# STIMULUS

class Train(Stream):
    """Bursts of the test conditions on channel 0, one after another."""

    def __init__(self, rng, ebn0_db):
        super().__init__(rng, ebn0_db, LEVEL_DBFS, RATE)
        self.set = receiver_set(self)
        self.command(0, 0, "COMMIT", self.set)
        self.next_start = GAP_SYMBOLS * sps()
        self.plan = []

    def add(self, fading, deep_fades=(), score_from_block=0):
        cs = self.set
        fmt = tx.BurstFormat(RATE, cs.rows, cs.cols, cs.max_blocks, cs.sync, cs.postamble)
        burst = tx.random_burst(fmt, self.rng)
        start = self.next_start + self.rng.uniform(0, sps())
        self.channels[0].bursts.append(BurstPlacement(
            burst, start, carrier_offset_hz=RATE / 16.0, phase=self.rng.uniform(-np.pi, np.pi),
            fading=Fading(RATE) if fading else None, deep_fades=list(deep_fades)))
        self.next_start += (burst.length + GAP_SYMBOLS) * sps()
        self.last_sample = int(self.next_start)
        self.plan.append({"sync_end": start + (fmt.payload_start - 1) * sps(),
                          "bits": "".join(str(int(b)) for b in burst.bits),
                          "score_from_block": score_from_block})


def fading_train(rng, ebn0_db, bursts):
    train = Train(rng, ebn0_db)
    for _ in range(bursts):
        train.add(fading=True)
    return train


def noise_train(rng, symbols):
    """Noise alone at the noise power of the target point."""
    train = Train(rng, EBN0_DB)
    train.last_sample = symbols * sps()
    return train


def fade_train(rng, lags):
    """One burst per lag: a 30 dB fade of 100 symbols in the payload that ends the lag in
    symbols before block 2 starts. Blocks 2 and 3 are scored."""
    train = Train(rng, EBN0_DB)
    payload_start = 32 + 24
    for lag in lags:
        end = payload_start + 2 * ROWS * COLS - lag
        train.add(fading=False, deep_fades=[DeepFade(end - FADE_SYMBOLS, FADE_SYMBOLS,
                                                     FADE_DEPTH_DB)],
                  score_from_block=2)
        train.plan[-1]["lag"] = lag
    return train


def float_bursts(train):
    """The floating-point receiver on the same input samples, from the restart sample."""
    samples = train.samples[1:]
    cs = train.set
    cs.coefficients = BANKS[cs.bank]
    rx = float_rx.receive(samples[:, 0] + 1j * samples[:, 1], cs)
    stamps = np.array(rx.trace.stamp)
    return [{"open": int(stamps[b.open_symbol]) * (sps() // 4) + 1, "cause": int(b.cause),
             "bits": "".join(str(int(v)) for v in b.bits)} for b in rx.bursts]


# CASES
# name: (builder, measured by the float receiver too)
FULL_POINTS = (9, 10, 11, 12, 13, 14, 15)
CASES = {"ber_%d" % p: (lambda rng, p=p: fading_train(rng, float(p), 20), True)
         for p in FULL_POINTS}
CASES.update({
    "detect_1": (lambda rng: fading_train(rng, EBN0_DB, 100), False),
    "detect_2": (lambda rng: fading_train(rng, EBN0_DB, 100), False),
    "detect_3": (lambda rng: fading_train(rng, EBN0_DB, 100), False),
    "noise_1": (lambda rng: noise_train(rng, 50000), False),
    "noise_2": (lambda rng: noise_train(rng, 50000), False),
    "fade": (lambda rng: fade_train(rng, range(0, 32, 2)), False),
    "ber_short": (lambda rng: fading_train(rng, 20.0, 4), True),
    "noise_short": (lambda rng: noise_train(rng, 4000), False),
    "fade_short": (lambda rng: fade_train(rng, (RECOVERY_SYMBOLS, RECOVERY_SYMBOLS)), False),
})


def case_seed(name):
    """The points of one curve share their draws, so they see the same noise."""
    return "ber" if name.startswith("ber_") else name


def generate(name, out, seed):
    builder, with_float = CASES[name]
    train = builder(case_rng(seed, case_seed(name)))
    freeze(train)
    directory = os.path.join(out, name)
    results = write_run(directory, Run("", train), Case(None, ("large", "small"), "", OPTIONS))
    model = results[0]
    plan = {"case": name, "seed": seed, "ebn0_db": train.ebn0_db, "sent": train.plan,
            "samples": int(train.samples.shape[0]),
            "model": {"open": [int(s) for s in model.open_stamps],
                      "causes": [int(c) for c in model.causes]}}
    if not train.plan:
        plan["symbols"] = len(model_run(train, 0, trace=True).symbols)
    if with_float:
        plan["float"] = float_bursts(train)
    with open(os.path.join(directory, "plan.json"), "w") as out_file:
        json.dump(plan, out_file)
    print("%s: %d bursts sent, the bit-exact model delivers %d (%s)" % (
        name, len(train.plan), len(model.causes),
        " ".join(CAUSE_NAMES[c] for c in model.causes) or "none"))


# SCORING

class Tally:
    def __init__(self):
        self.sent = self.detected = self.extra = 0
        self.bits = self.errors = 0                  # detected bursts only
        self.all_bits = self.all_errors = 0          # missed bursts count every bit wrong

    def add(self, other):
        for key in vars(self):
            setattr(self, key, getattr(self, key) + getattr(other, key))

    def ber(self):
        return self.errors / self.bits if self.bits else float("nan")

    def all_ber(self):
        return self.all_errors / self.all_bits if self.all_bits else float("nan")

    def line(self):
        return ("%d of %d bursts detected, %d extra; BER %.2e (%d errors in %d bits of detected "
                "bursts); with missed bursts %.2e (%d in %d)" % (
                    self.detected, self.sent, self.extra, self.ber(), self.errors, self.bits,
                    self.all_ber(), self.all_errors, self.all_bits))


def bits_of(text):
    return np.array([int(c) for c in text], dtype=np.uint8)


def score(sent, delivered):
    """delivered: (open sample, cause, bits) in delivery order. A sent burst is detected by
    the first delivered burst that opened within OPEN_WINDOW symbols after its sync word."""
    tally = Tally()
    taken = set()
    for entry in sent:
        wanted = bits_of(entry["bits"])
        tally.sent += 1
        tally.all_bits += wanted.size
        match = None
        for index, (opened, _, _) in enumerate(delivered):
            if index not in taken and 0 <= opened - entry["sync_end"] < OPEN_WINDOW * sps():
                match = index
                break
        if match is None:
            tally.all_errors += wanted.size
            continue
        taken.add(match)
        errors = bit_errors(delivered[match][2], wanted)
        tally.detected += 1
        tally.bits += wanted.size
        tally.errors += errors
        tally.all_errors += errors
    tally.extra = len(delivered) - len(taken)
    return tally


def rtl_bursts(directory, plan):
    """The design's bursts with the open stamps of the bit-exact model, which the harness has
    compared word by word. Returns (bursts, the design equals the model)."""
    with open(os.path.join(directory, "harness.status")) as status:
        equal = status.read().strip() == "0"
    got = read_dump(os.path.join(directory, "received.txt")).get(0, [])
    opens = plan["model"]["open"]
    if not equal or len(got) != len(opens):
        # Without the model's stamps a burst is placed by the sample after which it left.
        with open(os.path.join(directory, "received.txt")) as dump:
            left = [int(line.split()[-1]) for line in dump if line.startswith("# channel 0 ")]
        opens = [sample - (BLOCKS * ROWS * COLS + 16 + OPEN_WINDOW // 2) * sps()
                 for sample in left]
    bursts = [(opened, (words[0][0] >> 22) & 3, payload_bits(words))
              for opened, words in zip(opens, got)]
    return bursts, equal


def float_of(plan):
    return [(b["open"], b["cause"], bits_of(b["bits"])) for b in plan["float"]]


def load(directory):
    with open(os.path.join(directory, "plan.json")) as plan_file:
        return json.load(plan_file)


def crossing(points, level=BER_TARGET):
    """Eb/N0 at a BER from (dB, errors, bits), on log10(BER) with a floor of half an error."""
    values = [(db, math.log10(max(errors, 0.5) / bits)) for db, errors, bits in points]
    target = math.log10(level)
    for (db_a, a), (db_b, b) in zip(values, values[1:]):
        if a > target >= b:
            return db_a + (a - target) / (a - b) * (db_b - db_a)
    return None


def report(lines, met):
    for line in lines:
        print(line)
    print("TARGET MET" if met else "TARGET MISSED")
    print("TEST PASSED" if met else "TEST FAILED")
    return 0 if met else 1


def equality_line(name, equal):
    return "%s: the design's bursts %s the bit-exact model's" % (
        name, "equal" if equal else "DIFFER FROM")


def target_ber(directories, short):
    tally = Tally()
    lines = []
    equal_all = True
    for directory in directories:
        plan = load(directory)
        bursts, equal = rtl_bursts(directory, plan)
        part = score(plan["sent"], bursts)
        tally.add(part)
        equal_all &= equal
        lines += ["%s seed %d at %.1f dB: %s" % (plan["case"], plan["seed"], plan["ebn0_db"],
                                                 part.line()), equality_line(plan["case"], equal)]
        if short:
            floating = score(plan["sent"], float_of(plan))
            same = len(bursts) == len(plan["float"]) and all(
                np.array_equal(b[2], f[2]) for b, f in zip(bursts, float_of(plan)))
            lines.append("float receiver: %s; decoded bits %s the design's" % (
                floating.line(), "equal" if same else "DIFFER FROM"))
            equal_all &= same
    if short:
        met = tally.errors == 0 and tally.detected == tally.sent and tally.extra == 0
        lines.append("short run: every burst detected and decoded without error: %s"
                     % ("yes" if met else "no"))
    else:
        met = tally.bits > 0 and tally.ber() <= BER_TARGET and tally.all_bits >= 20000
        lines.append("BER %.2e over detected bursts (target %.0e), %.2e with missed bursts"
                     % (tally.ber(), BER_TARGET, tally.all_ber()))
    return report(lines, met and equal_all)


def target_detect(directories):
    tally = Tally()
    lines = []
    equal_all = True
    for directory in directories:
        plan = load(directory)
        bursts, equal = rtl_bursts(directory, plan)
        part = score(plan["sent"], bursts)
        tally.add(part)
        equal_all &= equal
        lines += ["%s seed %d: %s" % (plan["case"], plan["seed"], part.line()),
                  equality_line(plan["case"], equal)]
    rate = tally.detected / tally.sent if tally.sent else 0.0
    lines.append("preamble detection %.4f (%d of %d, target %.2f)"
                 % (rate, tally.detected, tally.sent, DETECT_TARGET))
    return report(lines, equal_all and tally.sent >= 300 and rate >= DETECT_TARGET)


def target_false_alarm(directories, short):
    opened = symbols = 0
    lines = []
    equal_all = True
    for directory in directories:
        plan = load(directory)
        bursts, equal = rtl_bursts(directory, plan)
        opened += len(bursts)
        symbols += plan["symbols"]
        equal_all &= equal
        lines += ["%s seed %d: %d bursts opened in %d symbols of noise" % (
            plan["case"], plan["seed"], len(bursts), plan["symbols"]),
            equality_line(plan["case"], equal)]
    rate = opened / symbols if symbols else float("nan")
    lines.append("false alarms %.2e per symbol (%d in %d, target %.0e)"
                 % (rate, opened, symbols, FALSE_ALARM_TARGET))
    enough = symbols >= (4000 if short else 100000)
    return report(lines, equal_all and enough and rate <= FALSE_ALARM_TARGET)


def sent_symbol(block, t):
    """Burst symbol at which decoded symbol t of a payload block was sent."""
    row, col = divmod(t, COLS)
    return 32 + 24 + block * ROWS * COLS + col * ROWS + row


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


def target_fade(directories, short):
    """Recovery is the smallest lag from which every tried lag decodes its scored blocks
    without error in a burst that ends NORMAL."""
    lines = []
    equal_all = True
    good = {}
    tag_faults = 0
    for directory in directories:
        plan = load(directory)
        bursts, equal = rtl_bursts(directory, plan)
        got_words = read_dump(os.path.join(directory, "received.txt")).get(0, [])
        equal_all &= equal
        lines.append(equality_line(plan["case"], equal))
        taken = set()
        for entry in plan["sent"]:
            wanted = bits_of(entry["bits"])
            skip = entry["score_from_block"] * len(wanted) // BLOCKS
            fade_end = 32 + 24 + entry["score_from_block"] * ROWS * COLS - entry["lag"]
            match = None
            for index, (opened, _, _) in enumerate(bursts):
                if index not in taken and 0 <= opened - entry["sync_end"] < OPEN_WINDOW * sps():
                    match = index
                    break
            if match is None:
                lines.append("lag %d: burst not detected" % entry["lag"])
                ok = False
            else:
                taken.add(match)
                _, cause, got = bursts[match]
                errors = bit_errors(got[skip:], wanted[skip:])
                early = bit_errors(got[:skip], wanted[:skip])
                ok = cause == NORMAL and errors == 0
                faults = fade_tags(got_words[match], fade_end - FADE_SYMBOLS, fade_end)
                tag_faults += len(faults)
                tagged = sum(user >> 9 & 1 for _, user, _ in got_words[match][1:])
                lines.append("lag %d: %s, %d errors in %d scored bits, %d in the %d bits of "
                             "the blocks before, %d words with the fade tag" % (
                                 entry["lag"], CAUSE_NAMES[cause], errors, wanted.size - skip,
                                 early, skip, tagged))
                lines += ["lag %d: %s" % (entry["lag"], fault) for fault in faults]
            good[entry["lag"]] = good.get(entry["lag"], True) and ok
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
    return report(lines, equal_all and met)


def target_fixed(directories):
    """Eb/N0 at BER 1e-3 of the design and of the float receiver on the same samples."""
    design = []
    floating = []
    lines = []
    equal_all = True
    for directory in directories:
        plan = load(directory)
        bursts, equal = rtl_bursts(directory, plan)
        equal_all &= equal
        ours = score(plan["sent"], bursts)
        theirs = score(plan["sent"], float_of(plan))
        design.append((plan["ebn0_db"], ours.errors, ours.bits))
        floating.append((plan["ebn0_db"], theirs.errors, theirs.bits))
        lines += ["%.1f dB design: %s" % (plan["ebn0_db"], ours.line()),
                  "%.1f dB float:  %s" % (plan["ebn0_db"], theirs.line()),
                  equality_line(plan["case"], equal)]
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
    return report(lines, equal_all and met)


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
    args = parser.parse_args(argv)

    if args.command == "generate":
        generate(args.case, args.out, args.seed)
        return 0
    for directory in args.directories:
        for name in ("plan.json", "harness.status", "received.txt"):
            if not os.path.exists(os.path.join(directory, name)):
                print("ERROR: %s has no %s" % (directory, name))
                print("TEST FAILED")
                return 1
    if args.target == "ber":
        return target_ber(args.directories, args.short)
    if args.target == "fixed":
        return target_fixed(args.directories)
    if args.target == "detect":
        return target_detect(args.directories)
    if args.target == "false-alarm":
        return target_false_alarm(args.directories, args.short)
    return target_fade(args.directories, args.short)


if __name__ == "__main__":
    sys.exit(main())
