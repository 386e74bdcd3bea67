"""BER of the floating-point and bit-exact receivers on the same input samples.

score(sent, delivered) is the scoring used for every receiver, the design
included: sent is the payload bits of each transmitted burst and delivered the
payload bits of each delivered burst of the channel, both in time order.
"""
from collections import Counter
from dataclasses import dataclass, field

import numpy as np

from . import channel, config, float_rx, tx
from .fixed import channel_rx, shadow, vectors

LEVEL_DBFS = -20.0
GAP_SYMBOLS = 40
MATCH_FRACTION = 0.75
SOFT_BINS = (0, 8, 16, 24, 32, 40, 48, 56, 63, float("inf"))
SHADOW_DIP_DB = -3.0
END_CAUSES = ("NORMAL", "NO_POSTAMBLE", "LOST", "TRUNCATED")
BANKS = vectors.coefficient_banks()


@dataclass
class Score:
    """Bits of detected bursts and their errors, and the bursts missed."""
    bits: int = 0
    errors: int = 0
    bursts: int = 0
    detected: int = 0
    missed_bits: int = 0
    matches: list = field(default_factory=list)     # delivered index of each sent burst

    @property
    def ber(self):
        """Over the payload of detected bursts, with bits missing from them as errors."""
        return self.errors / self.bits if self.bits else float("nan")

    @property
    def ber_with_missed(self):
        """As ber, with every bit of a missed burst also counted as an error."""
        total = self.bits + self.missed_bits
        return (self.errors + self.missed_bits) / total if total else float("nan")

    def add(self, other):
        for name in ("bits", "errors", "bursts", "detected", "missed_bits"):
            setattr(self, name, getattr(self, name) + getattr(other, name))
        self.matches += other.matches


def score(sent, delivered):
    """Match delivered bursts to sent ones in order and count bit errors.

    A delivered burst belongs to the earliest unmatched sent burst, later than
    the last match, with which at least 3/4 of the bits they both have agree.
    A burst opened at the wrong symbol decodes to about half right, so this
    also checks where it was opened. A sent burst with no match is missed.
    """
    result = Score()
    next_sent = 0
    matches = [None] * len(sent)
    for index, bits in enumerate(delivered):
        bits = np.asarray(bits)
        for number in range(next_sent, len(sent)):
            count = min(bits.size, len(sent[number]))
            if count and np.count_nonzero(bits[:count] == sent[number][:count]) >= \
                    MATCH_FRACTION * count:
                matches[number] = index
                next_sent = number + 1
                break
    for number, wanted in enumerate(sent):
        wanted = np.asarray(wanted)
        result.bursts += 1
        if matches[number] is None:
            result.missed_bits += wanted.size
            continue
        got = np.asarray(delivered[matches[number]])
        count = min(got.size, wanted.size)
        result.detected += 1
        result.bits += wanted.size
        result.errors += int(np.count_nonzero(got[:count] != wanted[:count])) + wanted.size - count
    result.matches = matches
    return result


# STIMULUS

def default_set(fmt, level_dbfs=LEVEL_DBFS, freq_word=0):
    """Receiver set for a format at a level: detect at -6 dB, fade at -9 dB of nominal."""
    nominal = config.nominal_power(level_dbfs)
    bank = shadow.RATE_CODE[fmt.symbol_rate]
    return config.ChannelSet(
        symbol_rate=fmt.symbol_rate, freq_word=freq_word, bank=bank,
        det_thr=int(nominal / 4), fade_thr=int(nominal / 8),
        rows=fmt.rows, cols=fmt.cols, max_blocks=fmt.num_blocks,
        sync=fmt.sync, postamble=fmt.postamble, coefficients=BANKS[bank])


def burst_train(fmt, num_bursts, rng, fading=False, carrier_offset_hz=0.0,
                deep_fade=None, level_dbfs=LEVEL_DBFS, freq_word=0):
    """A channel carrying `num_bursts` bursts separated by quiet gaps."""
    sps = tx.samples_per_symbol(fmt.symbol_rate)
    placements = []
    start = GAP_SYMBOLS * sps
    for _ in range(num_bursts):
        burst = tx.random_burst(fmt, rng)
        placements.append(channel.BurstPlacement(
            burst, start + rng.uniform(0, sps),
            carrier_offset_hz=carrier_offset_hz,
            phase=rng.uniform(-np.pi, np.pi),
            fading=channel.Fading(fmt.symbol_rate) if fading else None,
            deep_fades=[deep_fade] if deep_fade else []))
        start += (fmt.length + GAP_SYMBOLS) * sps
    num_samples = int(start + GAP_SYMBOLS * sps)
    return channel.Channel(freq_word, level_dbfs, placements), num_samples


def stimulus(fmt, num_bursts, ebn0_db, seed, fading=False, carrier_offset_hz=0.0,
             deep_fade=None, clean=None):
    """(channel, samples) for a point. Sample 0 is dropped, because the bit-exact
    receiver restarts at stamp 1 after its enabling commit at stamp 0. The
    noise-free samples are appended to the list `clean` if one is given."""
    rng = np.random.default_rng(seed)
    chan, num_samples = burst_train(fmt, num_bursts, rng, fading, carrier_offset_hz, deep_fade)
    samples, _ = channel.synthesize(num_samples, [chan], rng, ebn0_db=ebn0_db, clean=clean)
    return chan, samples


def sent_bits(chan):
    return [placement.burst.bits for placement in chan.bursts]


# RECEIVERS

def first_centres(fmt, chan):
    return [float_rx.symbol_centre(p.start - 1, fmt.symbol_rate) for p in chan.bursts]


def run_float(fmt, chan, samples, true_offset=False, true_timing=False, true_level=False,
              second_pass=(), clean=None):
    """Score of pass 1 and the float receiver. With second_pass spans or the
    noise-free samples (clean), the receiver also decodes every block by the
    second pass or coherently, and scores() gives each decoding's score."""
    cfg = default_set(fmt)
    firsts = first_centres(fmt, chan)
    centres = None
    if true_timing:
        centres = [(first, p.burst.length) for first, p in zip(firsts, chan.bursts)]
    reference = None
    if clean is not None:
        reference = (clean[1:], [(first, p.burst.differential)
                                 for first, p in zip(firsts, chan.bursts)])
    rx = float_rx.receive(samples[1:], cfg,
                          doppler_hz=chan.bursts[0].carrier_offset_hz if true_offset else None,
                          centres=centres,
                          level=config.nominal_power(chan.level_dbfs) if true_level else None,
                          second_pass=second_pass, reference=reference)
    return score(sent_bits(chan), [burst.bits for burst in rx.bursts]), rx


def scores(chan, rx):
    return {name: score(sent_bits(chan), [burst.bits for burst in bursts])
            for name, bursts in rx.decoded.items()}


# ERROR BREAKDOWN

def breakdown(fmt, chan, rx, bursts, point):
    """Counts that place the errors of one decoding of the float receiver.

    Every burst is sorted by how it ended or was missed, and every sent block
    of a NORMAL burst is tallied with the mean shadowing over its symbols.
    Sent and missed bursts are also tallied by the shadowing of their sync word.
    Openings are measured in symbols from the true end of the sync word.
    """
    counts = Counter()
    firsts = first_centres(fmt, chan)
    sync_end = fmt.payload_start - 1

    # openings
    offsets = {}
    for burst in bursts:
        pos = rx.trace.pos[burst.open_symbol]
        for number, (first, placement) in enumerate(zip(firsts, chan.bursts)):
            if first - 4 * 32 <= pos <= first + (placement.burst.length + 4) * 32:
                offsets.setdefault(number, []).append(int(round((pos - first) / 32)) - sync_end)
                break
        else:
            counts["opened_outside"] += 1

    for number, placement in enumerate(chan.bursts):
        wanted = placement.burst.bits
        opened = offsets.get(number, [])
        wrong = any(offset != 0 for offset in opened)
        counts["wrong_open"] += wrong
        sync_shadow = None
        if placement.shadow_db is not None:
            sync_shadow = float(np.mean(placement.shadow_db[fmt.sync_start:fmt.payload_start]))
            counts["sync_dip"] += sync_shadow < SHADOW_DIP_DB
        if point.matches[number] is None:
            kind = "wrong_open" if wrong else ("opened" if opened else "never_opened")
            counts["missed_" + kind] += 1
            counts["missed_bits_" + kind] += wanted.size
            if sync_shadow is not None:
                counts["missed_sync_shadow_sum"] += sync_shadow
                counts["missed_sync_dip"] += sync_shadow < SHADOW_DIP_DB
            continue
        got = np.asarray(bursts[point.matches[number]].bits)
        cause = END_CAUSES[bursts[point.matches[number]].cause]
        count = min(got.size, wanted.size)
        wrong_bits = got[:count] != wanted[:count]
        counts["bursts_" + cause] += 1
        counts["short_bits_" + cause] += wanted.size - count
        counts["errors_" + cause] += int(np.count_nonzero(wrong_bits))
        if cause != "NORMAL" or placement.shadow_db is None:
            continue

        # blocks and their shadowing
        for block in range(fmt.num_blocks):
            bits = wrong_bits[block * fmt.bits_per_block:(block + 1) * fmt.bits_per_block]
            start = fmt.payload_start + block * fmt.block_length
            shadow = float(np.mean(placement.shadow_db[start:start + fmt.block_length]))
            errors = int(np.count_nonzero(bits))
            kinds = ["blocks"] + (["failing"] if errors else [])
            for kind in kinds:
                counts[kind] += 1
                counts[kind + "_shadow_sum"] += shadow
                counts[kind + "_dip"] += shadow < SHADOW_DIP_DB
            counts["errors_in_dip"] += errors if shadow < SHADOW_DIP_DB else 0
    return counts


def describe_breakdown(name, counts):
    keys = sorted(counts)
    return "%s breakdown %s" % (name, " ".join("%s=%s" % (key, round(counts[key], 3))
                                                for key in keys))


def run_fixed(fmt, chan, samples, trace=False):
    fields = shadow.from_channel_set(default_set(fmt))
    result = channel_rx.run(channel.to_int16(samples), [(0, "COMMIT", fields)], BANKS,
                            trace=trace)
    delivered = [payload_bits(words) for words in result.bursts]
    return score(sent_bits(chan), delivered), result


def payload_bits(words):
    count = words[0][0] & 0xFFFF
    data = np.array([word for word, _, _ in words[1:]], dtype=np.uint64)
    bits = ((data[:, None] >> np.arange(32, dtype=np.uint64)) & 1).astype(np.uint8).ravel()
    return bits[:count]


def missed_report(fmt, chan, point, result):
    """For each burst the bit-exact receiver missed: the fading gain over its sync word and the
    sync correlation at the symbol where a detected burst of the run would have opened."""
    from .fixed.frm import correlate
    sps = tx.samples_per_symbol(fmt.symbol_rate)
    length = len(fmt.sync)

    def sync_end(number):
        return chan.bursts[number].start + (fmt.prefix_length + length - 1) * sps

    delays = [result.open_stamps[match] - sync_end(number)
              for number, match in enumerate(point.matches) if match is not None]
    delay = float(np.median(delays)) if delays else 0.0
    lines = []
    for number, match in enumerate(point.matches):
        if match is not None:
            continue
        gain = chan.bursts[number].gain
        first = (tx.PULSE_SPAN + fmt.prefix_length) * sps
        power = np.abs(gain[first:first + length * sps]) ** 2 if gain is not None \
            else np.ones(length * sps)
        per_symbol = 10 * np.log10(power.reshape(length, sps).mean(axis=1))
        due = sync_end(number) + delay
        history = []
        nearest = None
        for symbol, soft in result.symbols:
            history.append((soft.i, soft.q))
            if nearest is None or abs(symbol.stamp - due) < abs(nearest[0] - due):
                c, a = correlate(history[-length:], fmt.sync)
                nearest = (symbol.stamp, c, a, symbol.present)
        _, c, a, present = nearest
        lines.append("missed burst %d: sync gain mean %.1f dB, lowest symbol %.1f dB; at the "
                     "opening symbol 16C/A %.1f, A %d, present %d"
                     % (number, 10 * np.log10(power.mean()), per_symbol.min(),
                        16 * c / max(a, 1), a, present))
    return lines


def soft_histogram(rails):
    """Fraction of soft rail magnitudes in SOFT_BINS (the last bin, 63 and above, is full scale)."""
    counts, _ = np.histogram(np.abs(np.asarray(rails, dtype=float)), bins=SOFT_BINS)
    return counts / max(len(rails), 1)


def float_rails(rx):
    soft = np.array([s for s, mode in zip(rx.trace.soft, rx.trace.mode) if mode])
    return np.concatenate([soft.real, soft.imag])


def fixed_rails(result):
    rails = [value for symbol, soft in result.symbols if symbol.track
             for value in (soft.i, soft.q)]
    return np.array(rails)


def false_alarms(fmt, num_symbols, ebn0_db, seed):
    """Bursts opened on noise alone at the noise level of an Eb/N0 point."""
    rng = np.random.default_rng(seed)
    sps = tx.samples_per_symbol(fmt.symbol_rate)
    power = channel.noise_variance(LEVEL_DBFS, fmt.symbol_rate, ebn0_db)
    quiet = channel.Channel(0, LEVEL_DBFS)
    samples, _ = channel.synthesize(num_symbols * sps, [quiet], rng, noise_power=power)
    rx = float_rx.receive(samples, default_set(fmt))
    return len(rx.bursts), len(rx.trace.soft)


def target_format(rate, seed):
    rng = np.random.default_rng(seed)
    return tx.BurstFormat(rate, rows=16, cols=8, num_blocks=4,
                          sync=tx.random_word(rng, 24), postamble=tx.random_word(rng, 16))


def describe(name, point):
    return ("%s: %d of %d bursts detected, %d errors in %d bits, BER %.2e; "
            "with missed bursts %d in %d, BER %.2e"
            % (name, point.detected, point.bursts, point.errors, point.bits, point.ber,
               point.errors + point.missed_bits, point.bits + point.missed_bits,
               point.ber_with_missed))


def main():
    import argparse

    parser = argparse.ArgumentParser(description="BER of the floating-point and bit-exact "
                                                 "receivers on the same noise.")
    parser.add_argument("--rate", type=int, default=9600)
    parser.add_argument("--ebn0", type=float, nargs="+", default=[11.0])
    parser.add_argument("--fading", action="store_true", help="Rician, shadowing and Doppler spread")
    parser.add_argument("--bits", type=int, default=20000, help="at least this many per point")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--offset", type=float, default=None, help="carrier offset in Hz, Rs/16 if omitted")
    parser.add_argument("--receiver", choices=("float", "fixed", "both"), default="float")
    parser.add_argument("--true-offset", action="store_true", help="float: known carrier offset")
    parser.add_argument("--true-timing", action="store_true", help="float: known symbol centres")
    parser.add_argument("--true-level", action="store_true", help="float: nominal level")
    parser.add_argument("--second-pass", type=int, nargs="+", default=[], metavar="L",
                        help="float: also decode by the second pass with each span L")
    parser.add_argument("--coherent", action="store_true",
                        help="float: also decode coherent soft symbols from the true channel")
    parser.add_argument("--breakdown", action="store_true",
                        help="float: where the errors are, and the shadowing of failing blocks")
    parser.add_argument("--histogram", action="store_true",
                        help="soft rail magnitudes of tracking-mode symbols")
    parser.add_argument("--misses", action="store_true",
                        help="fixed: channel gain and sync correlation of each missed burst")
    parser.add_argument("--noise-only", type=int, default=0, metavar="SYMBOLS",
                        help="count false alarms on this many symbols of noise instead")
    args = parser.parse_args()

    fmt = target_format(args.rate, args.seed)
    if args.noise_only:
        opened, symbols = false_alarms(fmt, args.noise_only, args.ebn0[0], args.seed + 1)
        print("rate %d noise for Eb/N0 %.1f dB: %d bursts opened in %d symbols, %.2e per symbol"
              % (args.rate, args.ebn0[0], opened, symbols, opened / symbols))
        return
    bursts = -(-args.bits // fmt.payload_bits)
    offset = args.rate / 16 if args.offset is None else args.offset
    for ebn0 in args.ebn0:
        clean = [] if args.coherent else None
        chan, samples = stimulus(fmt, bursts, ebn0, args.seed + 1, args.fading, offset,
                                 clean=clean)
        head = "rate %d Eb/N0 %.1f dB %s seed %d" % (args.rate, ebn0,
                                                     "fading" if args.fading else "AWGN", args.seed)
        if args.receiver in ("float", "both"):
            point, rx = run_float(fmt, chan, samples, args.true_offset, args.true_timing,
                                  args.true_level, args.second_pass,
                                  clean[0] if clean else None)
            for name, variant in scores(chan, rx).items():
                label = head + " float" + ("" if name == float_rx.PASS_1 else " " + name)
                print(describe(label, variant), flush=True)
                if args.breakdown:
                    print(describe_breakdown(label, breakdown(fmt, chan, rx, rx.decoded[name],
                                                              variant)), flush=True)
            if args.histogram:
                print("float soft histogram", " ".join("%.4f" % v for v in
                                                       soft_histogram(float_rails(rx))))
        if args.receiver in ("fixed", "both"):
            point, result = run_fixed(fmt, chan, samples, trace=args.histogram or args.misses)
            print(describe(head + " fixed", point), flush=True)
            if args.misses:
                print("\n".join(missed_report(fmt, chan, point, result)))
            if args.histogram:
                print("fixed soft histogram", " ".join("%.4f" % v for v in
                                                       soft_histogram(fixed_rails(result))))


if __name__ == "__main__":
    main()
