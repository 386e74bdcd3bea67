from dataclasses import dataclass, field

import numpy as np

from . import channel, coeffs, config, float_rx, tx

LEVEL_DBFS = -20.0
GAP_SYMBOLS = 40


@dataclass
class Point:
    """Outcome of one run: bits compared, errors, bursts sent and detected."""
    bits: int = 0
    errors: int = 0
    bursts: int = 0
    detected: int = 0
    causes: list = field(default_factory=list)

    @property
    def ber(self):
        return self.errors / self.bits if self.bits else float("nan")


def default_set(fmt, level_dbfs=LEVEL_DBFS, freq_word=0):
    """Receiver set for a format at a level: detect at -6 dB, fade at -9 dB of nominal."""
    nominal = config.nominal_power(level_dbfs)
    return config.ChannelSet(
        symbol_rate=fmt.symbol_rate, freq_word=freq_word,
        det_thr=int(nominal / 4), fade_thr=int(nominal / 8),
        rows=fmt.rows, cols=fmt.cols, max_blocks=fmt.num_blocks,
        sync=fmt.sync, postamble=fmt.postamble,
        coefficients=coeffs.coefficient_set(fmt.symbol_rate))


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


def run(fmt, num_bursts, ebn0_db, seed, fading=False, carrier_offset_hz=0.0, deep_fade=None,
        known_doppler=False):
    """Send a burst train through the channel and the float receiver.

    A burst that is missed counts all of its bits as errors.
    """
    rng = np.random.default_rng(seed)
    chan, num_samples = burst_train(fmt, num_bursts, rng, fading, carrier_offset_hz, deep_fade)
    samples, _ = channel.synthesize(num_samples, [chan], rng, ebn0_db=ebn0_db)
    rx = float_rx.receive(samples, default_set(fmt),
                          carrier_offset_hz if known_doppler else None)
    return score(chan, rx, fmt), rx


def false_alarms(fmt, num_symbols, ebn0_db, seed):
    """Bursts opened on noise alone at the noise level of an Eb/N0 point."""
    rng = np.random.default_rng(seed)
    sps = tx.samples_per_symbol(fmt.symbol_rate)
    power = channel.noise_variance(LEVEL_DBFS, fmt.symbol_rate, ebn0_db)
    quiet = channel.Channel(0, LEVEL_DBFS)
    samples, _ = channel.synthesize(num_symbols * sps, [quiet], rng, noise_power=power)
    rx = float_rx.receive(samples, default_set(fmt))
    return len(rx.bursts), len(rx.trace.soft)


def score(chan, rx, fmt):
    point = Point()
    sps = tx.samples_per_symbol(fmt.symbol_rate)
    stamps = np.array(rx.trace.stamp)
    received = list(rx.bursts)
    for placement in chan.bursts:
        sent = placement.burst.bits
        point.bits += sent.size
        point.bursts += 1

        # the burst whose sync word ended near the sent one
        sync_end = placement.start + (fmt.payload_start - 1) * sps
        match = None
        for burst in received:
            stamp = stamps[burst.open_symbol] * (sps // 4)
            if 0 <= stamp - sync_end < 12 * sps:
                match = burst
                break
        if match is None:
            point.errors += sent.size
            continue
        point.detected += 1
        point.causes.append(match.cause)
        count = min(sent.size, match.bits.size)
        point.errors += int(np.count_nonzero(match.bits[:count] != sent[:count]))
        point.errors += sent.size - count
    return point


def main():
    import argparse

    parser = argparse.ArgumentParser(description="BER of the floating-point receiver.")
    parser.add_argument("--rate", type=int, default=9600)
    parser.add_argument("--ebn0", type=float, default=11.0)
    parser.add_argument("--fading", action="store_true", help="Rician, shadowing and Doppler spread")
    parser.add_argument("--bits", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--offset", type=float, default=None, help="carrier offset in Hz, Rs/16 if omitted")
    parser.add_argument("--noise-only", type=int, default=0, metavar="SYMBOLS",
                        help="count false alarms on this many symbols of noise instead")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    fmt = tx.BurstFormat(args.rate, rows=16, cols=8, num_blocks=4,
                         sync=tx.random_word(rng, 24), postamble=tx.random_word(rng, 16))
    if args.noise_only:
        opened, symbols = false_alarms(fmt, args.noise_only, args.ebn0, args.seed + 1)
        print("rate %d noise for Eb/N0 %.1f dB: %d bursts opened in %d symbols, %.2e per symbol"
              % (args.rate, args.ebn0, opened, symbols, opened / symbols))
        return
    bursts = -(-args.bits // fmt.payload_bits)
    offset = args.rate / 16 if args.offset is None else args.offset
    point, _ = run(fmt, bursts, args.ebn0, args.seed + 1, fading=args.fading, carrier_offset_hz=offset)
    print("rate %d Eb/N0 %.1f dB %s: %d bits, %d errors, BER %.2e, detected %d of %d"
          % (args.rate, args.ebn0, "fading" if args.fading else "AWGN", point.bits, point.errors,
             point.ber, point.detected, point.bursts))


if __name__ == "__main__":
    main()
