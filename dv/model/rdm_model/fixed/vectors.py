import argparse
import math
import os

import numpy as np

from . import channel_rx, chan, dec, shadow
from .frm import NORMAL, TRUNCATED

BUILDS = {"large": (48, 96), "small": (8, 16)}      # NUM_CH, RATE_BUDGET
ID_VALUE = 0x52444D01
COEF_BASE = 0x1000
COEF_STRIDE = 0x400
COEF_BANKS = 8
BANK_TAPS = chan.BANK_TAPS
CHANNEL_BASE = 0x4000
COMMAND = 0x14
COMMIT_BIT = 1 << 8
FLUSH_BIT = 1 << 9
REG_STATE = 0x40
REG_RESTART = 0x44
REG_COMMIT = 0x48
REG_PARK = 0x4C
REG_BURSTS = 0x54
REG_FALSE_ALARMS = 0x58
REG_FADE_ONSETS = 0x5C
SETTLE = 2048          # quiet samples needed before the closing register reads
TAIL = 6144            # noise after the last burst


# FILE HELPERS

def write_lines(path, header, rows):
    with open(path, "w") as out:
        if header:
            out.write("# %s\n" % header)
        for row in rows:
            out.write(" ".join(str(int(v)) for v in row) + "\n" if row is not None else "\n")


def signed32(value):
    value = int(value) & 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def s_min(sweep, units, build="large"):
    budget = BUILDS[build][1]
    return max(sweep + 16, math.ceil(100 * units / budget))


def coef_address(bank, tap):
    return COEF_BASE + COEF_STRIDE * bank + 4 * tap


def lowpass_taps(rate_code):
    """Windowed-sinc taps with a DC gain of 2^17, cut at 1.25 times the symbol rate."""
    rate = shadow.RATES[rate_code]
    length = chan.fir_length(shadow.FIR_DECIM[rate_code])
    n = np.arange(length) - (length - 1) / 2.0
    cutoff = 1.25 * rate / 76800.0
    taps = np.sinc(2 * cutoff * n) * np.hamming(length)
    fixed = np.round(taps / taps.sum() * (1 << 17)).astype(np.int64)
    fixed[length // 2] += (1 << 17) - fixed.sum()
    return fixed


def coefficient_banks():
    """Banks 0, 1 and 2 hold the 2,400, 4,800 and 9,600 sym/s sets."""
    root = os.path.normpath(os.path.join(os.path.dirname(__file__), "..", "..", "..", ".."))
    banks = {}
    for code, rate in enumerate(shadow.RATES):
        name = "coeffs_%d.hex" % rate
        folders = (os.path.join(root, "dv", "tests", "cases"),)
        for folder in folders:
            path = os.path.join(folder, name)
            if os.path.exists(path):
                from ..coeffs import read_hex
                banks[code] = read_hex(path)
                break
        else:
            banks[code] = lowpass_taps(code)
    return banks


def test_signal(rng, count, tones, noise=2000.0, full_scale_run=64):
    """Noise and tones at 16 bits, with a run at full scale to reach the widths."""
    n = np.arange(count)
    x = noise * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    for amplitude, hertz in tones:
        x += amplitude * np.exp(2j * np.pi * hertz * n / 614400.0 + 1j * rng.uniform(0, 2 * np.pi))
    iq = np.stack([np.clip(np.round(x.real), -32768, 32767),
                   np.clip(np.round(x.imag), -32768, 32767)], axis=1).astype(np.int64)
    start = count // 3
    corners = np.array([[-32768, -32768], [32767, 32767], [-32768, 32767], [32767, -32768]])
    iq[start:start + full_scale_run] = corners[rng.integers(0, 4, full_scale_run)]
    return iq


# CHANNELIZER VECTORS

def chan_cases(rng):
    """name: (samples, banks, injections per channel)."""
    banks = coefficient_banks()
    banks[3] = np.full(chan.BANK_TAPS, (1 << 17) - 1, dtype=np.int64)   # saturates the FIR
    cases = {}

    def setting(rate, bank, hertz, enable=1):
        return {"ENABLE": enable, "RATE": rate, "BANK": bank,
                "FREQ": int(round(hertz * 2.0 ** 32 / 614400.0)) & 0xFFFFFFFF}

    for code, rate in enumerate(shadow.RATES):
        samples = test_signal(rng, 4096, [(9000.0, 12000.0 + 0.5 * rate), (6000.0, -60000.0)])
        cases["rate_%d" % rate] = (samples, banks, {0: [(0, setting(code, code, 12000.0), 0)]})

    samples = test_signal(rng, 6144, [(5000.0, 30000.0), (5000.0, -90000.0), (3000.0, 150000.0)])
    cases["mixed"] = (samples, banks, {
        0: [(0, setting(0, 0, 30000.0), 0)],
        3: [(5, setting(1, 1, -90000.0), 0)],
        7: [(17, setting(2, 2, 150000.0), 0)],
        12: [(40, setting(2, 3, 150000.0), 0)],
        47: [(3, setting(1, 1, 250000.0), 0)],
    })

    samples = test_signal(rng, 4096, [(8000.0, 20000.0), (8000.0, -45000.0)])
    aligned = {}
    for ch in range(0, 48, 4):
        code = (ch // 4) % 3
        aligned[ch] = [(100, setting(code, code, 20000.0 - 5000.0 * ch), 0)]
    cases["aligned"] = (samples, banks, aligned)

    samples = test_signal(rng, 6144, [(12000.0, 40000.0), (12000.0, 41000.0)])
    cases["freq_change"] = (samples, banks, {
        2: [(0, setting(2, 2, 40000.0), 0), (1999, setting(2, 2, 41000.0), 0),
            (3001, setting(1, 1, 40500.0), 1)],
    })

    # Full-scale input with every tap at +131,071 at 2,400 sym/s. An apply one sample after the
    # enable keeps P and sets FREQ to zero, which holds the NCO at 1/8 turn (5/8 on channel 1),
    # so the exact FIR sum passes 2^39 with either sign.
    samples = np.tile([32767, 32767], (6144, 1)).astype(np.int64)
    full = {}
    for ch, eighths in ((0, 1), (1, 5)):
        start = {"ENABLE": 1, "RATE": 0, "BANK": 3, "FREQ": eighths << 29}
        full[ch] = [(100, start, 0), (101, dict(start, FREQ=0), 0)]
    cases["full_taps"] = (samples, banks, full)

    samples = test_signal(rng, 6144, [(12000.0, -70000.0)])
    cases["enable"] = (samples, banks, {
        5: [(777, setting(2, 2, -70000.0), 0), (2500, setting(2, 2, 0, enable=0), 1),
            (3333, setting(1, 1, -70000.0), 0)],
        6: [(1000, setting(1, 1, 5000.0, enable=0), 1)],
    })
    return cases


def write_chan(directory, samples, banks, injections, build="large"):
    os.makedirs(directory, exist_ok=True)
    write_lines(os.path.join(directory, "coef.txt"), "bank tap value",
                ([bank, tap, value] for bank in sorted(banks)
                 for tap, value in enumerate(banks[bank])))
    events = sorted((sample, ch, fields, flush)
                    for ch, lst in injections.items() for sample, fields, flush in lst)
    write_lines(os.path.join(directory, "events.txt"), "sample ch en rate bank freq flush",
                ([sample, ch, f["ENABLE"], f["RATE"], f["BANK"], signed32(f["FREQ"]), flush]
                 for sample, ch, f, flush in events))
    write_lines(os.path.join(directory, "input.txt"), "I Q", samples)

    # sweep length and rate units over the run
    enabled = {}
    sweep = units = 0
    for sample in sorted({e[0] for e in events}):
        now = [(ch, f) for s, ch, f, _ in events if s == sample]
        due = {ch for ch, f in enabled.items() if f["ENABLE"]} | {ch for ch, _ in now}
        sweep = max(sweep, len(due))
        enabled.update(now)
        units = max(units, sum(shadow.units(f) for f in enabled.values()))
    write_lines(os.path.join(directory, "spacing.txt"), None, [[s_min(sweep, units, build)]])

    for ch, lst in injections.items():
        items, mix, cic = chan.run_channel(samples, lst, banks)
        rows = [[0, item[1] & 0xFFFF, item[2], item[3]] if item[0] == "DATA"
                else [1, item[1] & 0xFFFF, 0, 0] for item in items]
        write_lines(os.path.join(directory, "out_%d.txt" % ch), "kind stamp I Q", rows)
        write_lines(os.path.join(directory, "mix_%d.txt" % ch), "stamp I Q",
                    ([s & 0xFFFF, i, q] for s, i, q in mix))
        write_lines(os.path.join(directory, "cic_%d.txt" % ch), "stamp I Q",
                    ([s & 0xFFFF, i, q] for s, i, q in cic))


# DECODER VECTORS

POINTS = np.exp(1j * np.pi * np.arange(8) / 4)


def encoded_block(rng, rows, cols):
    from ..tcm import encode_block
    return encode_block(rng.integers(0, 2, 2 * (rows * cols - 2)), rows, cols)


def soft_cells(rng, coded, amplitude=24.0, sigma=0.0, erase=0.0):
    d = amplitude * POINTS[coded]
    d = d + sigma * (rng.standard_normal(d.size) + 1j * rng.standard_normal(d.size))
    rails = np.clip(np.round(np.stack([d.real, d.imag], axis=1)), -63, 63).astype(int)
    fade = (rng.random(d.size) < erase).astype(int)
    return [(int(i), int(q), int(f)) for (i, q), f in zip(rails, fade)]


def dec_cases(rng):
    """name: list of jobs (kind, ch, ...)."""
    limits = [(1, 16), (16, 1), (4, 4), (2, 8), (8, 2), (16, 16), (16, 2), (2, 16), (5, 16),
              (3, 7), (16, 9)]
    cases = {}

    jobs = []
    half = 0
    for rows, cols in limits:
        jobs.append(("OPEN", 0))
        for sigma in (0.0, 9.0):
            jobs.append(("BLOCK", 0, half, rows, cols,
                         soft_cells(rng, encoded_block(rng, rows, cols), sigma=sigma)))
            half ^= 1
        jobs.append(("CLOSE", 0, NORMAL))
    cases["shapes"] = jobs

    jobs = [("OPEN", 1)]
    half = 0
    for amplitude, sigma in ((24.0, 6.0), (30.0, 12.0), (36.0, 15.0), (63.0, 30.0), (90.0, 0.0)):
        rows, cols = [(16, 16), (8, 16), (16, 4)][int(rng.integers(0, 3))]
        jobs.append(("BLOCK", 1, half, rows, cols,
                     soft_cells(rng, encoded_block(rng, rows, cols), amplitude, sigma)))
        half ^= 1
    jobs.append(("CLOSE", 1, 1))
    cases["noisy"] = jobs

    jobs = [("OPEN", 2)]
    half = 0
    for erase in (0.1, 0.3, 1.0):
        jobs.append(("BLOCK", 2, half, 8, 8,
                     soft_cells(rng, encoded_block(rng, 8, 8), sigma=5.0, erase=erase)))
        half ^= 1
    cells = soft_cells(rng, encoded_block(rng, 16, 16), sigma=4.0)
    cells = [(i, q, 1 if 60 <= t < 160 else 0) for t, (i, q, _) in enumerate(cells)]
    jobs.append(("BLOCK", 2, half, 16, 16, cells))
    jobs.append(("CLOSE", 2, 2))
    cases["erasures"] = jobs

    zero = [(0, 0, 0)] * 16
    jobs = [("OPEN", 3), ("BLOCK", 3, 0, 4, 4, zero),
            ("BLOCK", 3, 1, 16, 16, [(0, 0, 1)] * 256),
            ("BLOCK", 3, 0, 2, 8, [(10, 10, 0), (-10, 10, 0), (0, 0, 0), (7, -7, 0)] * 4),
            ("CLOSE", 3, 0), ("APPLY", 3, 0)]
    cases["ties"] = jobs

    # many channels interleaved, with truncation and applies
    streams = []
    for ch in (0, 5, 9, 17, 31, 47):
        rows, cols = [(4, 4), (8, 8), (16, 16), (2, 16), (16, 1)][ch % 5]
        seq = []
        half = 0
        for burst in range(2):
            seq.append(("OPEN", ch))
            for _ in range(int(rng.integers(1, 4))):
                seq.append(("BLOCK", ch, half, rows, cols,
                            soft_cells(rng, encoded_block(rng, rows, cols), sigma=8.0, erase=0.05)))
                half ^= 1
            if burst == 1 and ch % 2:
                seq.append(("CLOSE", ch, TRUNCATED))
                seq.append(("APPLY", ch, 1))
            else:
                seq.append(("CLOSE", ch, int(rng.integers(0, 3))))
        if ch % 2 == 0:
            seq.append(("APPLY", ch, 0))
        streams.append(seq)
    jobs = []
    while any(streams):
        live = [s for s in streams if s]
        jobs.append(live[int(rng.integers(0, len(live)))].pop(0))
    cases["interleaved"] = jobs
    return cases


def decoder_output(jobs):
    out = []
    for job in jobs:
        kind, ch = job[0], job[1]
        if kind == "OPEN":
            out.append("OPEN %d" % ch)
        elif kind == "BLOCK":
            _, _, _, rows, cols, cells = job
            for u, fade, mismatch in zip(*dec.decode_block(cells, rows, cols)):
                out.append("PAY %d %d %d %d" % (ch, u, fade, mismatch))
        elif kind == "CLOSE":
            out.append("CLOSE %d %d" % (ch, job[2]))
        else:
            out.append("APPLY %d" % ch)
    return out


def write_dec(directory, jobs):
    os.makedirs(directory, exist_ok=True)
    with open(os.path.join(directory, "jobs.txt"), "w") as out:
        for job in jobs:
            kind, ch = job[0], job[1]
            if kind == "BLOCK":
                _, _, half, rows, cols, cells = job
                out.write("BLOCK %d %d %d %d\n" % (ch, half, rows, cols))
                for i, q, f in cells:
                    out.write("%d %d %d\n" % (i, q, f))
            elif kind == "OPEN":
                out.write("OPEN %d\n" % ch)
            elif kind == "CLOSE":
                out.write("CLOSE %d %d\n" % (ch, job[2]))
            else:
                out.write("APPLY %d %d\n" % (ch, job[2]))
    with open(os.path.join(directory, "out.txt"), "w") as out:
        out.write("\n".join(decoder_output(jobs)) + "\n")


# TOP-LEVEL SCENARIOS

class Scenario:
    """Channels, bursts and host commands on one input stream."""

    def __init__(self, rng, ebn0_db=25.0):
        self.rng = rng
        self.last_sample = 0
        self.ebn0_db = ebn0_db
        self.channels = {}        # ch: rdm_model.channel.Channel
        self.commands = {}        # ch: [(n_c, kind, fields)]

    def channel_set(self, ch, rate, hertz, level_dbfs=-18.0, **overrides):
        from .. import config, tx
        from ..channel import Channel
        sync = tx.random_word(self.rng, overrides.pop("sync_len", 16))
        post = tx.random_word(self.rng, overrides.pop("post_len", 16))
        power = config.nominal_power(level_dbfs)
        settings = dict(symbol_rate=rate, freq_word=tx.word_from_frequency(hertz),
                        bank=shadow.RATE_CODE[rate], det_thr=int(power / 4),
                        fade_thr=int(power / 16), sync=sync, postamble=post, rows=8, cols=8,
                        max_blocks=4, post_win=2, fade_limit=200, sync_thr=12)
        settings.update(overrides)
        cs = config.ChannelSet(**settings)
        if ch not in self.channels:
            self.channels[ch] = Channel(cs.freq_word, level_dbfs)
        return cs

    def burst(self, ch, cs, start_sample, blocks=2, fading=None, deep_fades=(), offset_hz=0.0):
        from .. import tx
        from ..channel import BurstPlacement
        fmt = tx.BurstFormat(cs.symbol_rate, cs.rows, cs.cols, blocks, cs.sync, cs.postamble)
        burst = tx.random_burst(fmt, self.rng)
        placement = BurstPlacement(burst, start_sample + self.rng.uniform(0, 1),
                                   carrier_offset_hz=offset_hz,
                                   phase=self.rng.uniform(-np.pi, np.pi), fading=fading,
                                   deep_fades=list(deep_fades))
        self.channels[ch].bursts.append(placement)
        sps = tx.samples_per_symbol(cs.symbol_rate)
        end = start_sample + (burst.length + 1) * sps
        self.last_sample = max(self.last_sample, end)
        return end

    def command(self, ch, n_c, kind, cs):
        self.commands.setdefault(ch, []).append((n_c, kind, shadow.from_channel_set(cs)))

    def synthesize(self):
        from ..channel import synthesize
        from ..channel import to_int16
        order = [self.channels[ch] for ch in sorted(self.channels)]
        total = self.last_sample + TAIL
        samples, _ = synthesize(total, order, self.rng, ebn0_db=self.ebn0_db,
                                reference=0)
        return to_int16(samples).astype(np.int64)


def top_cases(rng):
    cases = {}

    scenario = Scenario(rng)
    cs = scenario.channel_set(0, 9600, 40000.0)
    scenario.command(0, 0, "COMMIT", cs)
    end = scenario.burst(0, cs, 2000)
    scenario.burst(0, cs, end + 3000, blocks=3)
    cases["single"] = scenario

    scenario = Scenario(rng)
    for ch, rate, hertz in ((0, 2400, -150000.0), (3, 4800, 0.0), (6, 9600, 160000.0)):
        cs = scenario.channel_set(ch, rate, hertz, rows=4 if rate == 2400 else 8, cols=8)
        scenario.command(ch, 0, "COMMIT", cs)
        scenario.burst(ch, cs, 4000 + 1000 * ch, blocks=1 if rate == 2400 else 2)
    cases["rates"] = scenario

    scenario = Scenario(rng)
    cs0 = scenario.channel_set(0, 9600, 60000.0)
    scenario.command(0, 0, "COMMIT", cs0)
    end = scenario.burst(0, cs0, 1500)
    cs0b = scenario.channel_set(0, 9600, 60000.0, rows=4, cols=16, max_blocks=3)
    scenario.command(0, end - 3000, "COMMIT", cs0b)
    scenario.burst(0, cs0b, end + 6000, blocks=2)
    cs1 = scenario.channel_set(1, 9600, -60000.0)
    scenario.command(1, 0, "COMMIT", cs1)
    end1 = scenario.burst(1, cs1, 3000, blocks=3)
    scenario.command(1, end1 - 4000, "FLUSH", cs1)
    cs2 = scenario.channel_set(2, 4800, 0.0)
    scenario.command(2, 20000, "COMMIT", cs2)
    scenario.burst(2, cs2, 24000, blocks=1)
    cases["reconfig"] = scenario

    from ..channel import DeepFade, Fading
    scenario = Scenario(rng, ebn0_db=30.0)
    cs = scenario.channel_set(4, 9600, -30000.0, rows=16, cols=16, max_blocks=3, fade_limit=300)
    scenario.command(4, 0, "COMMIT", cs)
    scenario.burst(4, cs, 2000, blocks=2, fading=Fading(9600), deep_fades=[DeepFade(150, 100, 30.0)])
    cases["fade"] = scenario
    return cases


def write_top(directory, scenario, banks):
    os.makedirs(directory, exist_ok=True)
    samples = scenario.synthesize()
    total = samples.shape[0]
    write_lines(os.path.join(directory, "samples.txt"), "I Q", samples)

    # host accesses: ID, coefficients, then commands in stamp order
    # A bank number past the last bank is the model's name for a later load of a real bank.
    apb = [(0, "R", 0x0000, ID_VALUE)]
    for bank in sorted(b for b in banks if b < COEF_BANKS):
        for tap, value in enumerate(banks[bank]):
            apb.append((0, "W", coef_address(bank, tap), int(value) & 0xFFFFFFFF))
    commands = sorted(((n_c, ch, kind, fields) for ch, lst in scenario.commands.items()
                       for n_c, kind, fields in lst), key=lambda command: command[:2])
    for n_c, ch, kind, fields in commands:
        base = CHANNEL_BASE + 0x80 * ch
        for index, word in enumerate(shadow.to_words(fields)):
            apb.append((n_c, "W", base + 4 * index, word))
        apb.append((n_c, "W", COMMAND, ch | (COMMIT_BIT if kind == "COMMIT" else FLUSH_BIT)))

    sweep = units = 0
    results = {}
    for ch in sorted(scenario.channels):
        lst = [(n_c, kind, fields) for n_c, kind, fields in scenario.commands.get(ch, [])]
        result = channel_rx.run(samples, lst, banks, channel=ch)
        results[ch] = result
        if result.refused:
            raise ValueError("channel %d: refused %r" % (ch, result.refused))
        rows = []
        for burst in result.bursts:
            if rows:
                rows.append(None)
            rows.extend(burst)
        write_lines(os.path.join(directory, "expected_%d.txt" % ch), "tdata tuser tlast", rows)
        write_lines(os.path.join(directory, "stamps_%d.txt" % ch), "restart stamp",
                    ([s] for s in result.restarts))
        active = result.injections[-1][1] if result.injections else shadow.DISABLED
        sweep += 1 if active["ENABLE"] else 0
        units += max([shadow.units(f) for _, f, _ in result.injections] + [0])

    # closing reads once every channel has been quiet long enough
    last = total - 1
    for ch, result in results.items():
        events = (result.close_stamps + result.onset_stamps + result.parks
                  + [n for n, _, _ in result.injections])
        if any(last - SETTLE < s for s in events) or result.open_at_end:
            raise ValueError("channel %d is not quiet before the closing reads" % ch)
        active = result.injections[-1][1] if result.injections else shadow.DISABLED
        state = (active["ENABLE"] << 4) | (active["RATE"] << 5) | ((active["BANK"] & 7) << 8)
        base = CHANNEL_BASE + 0x80 * ch
        reads = [(REG_STATE, state),
                 (REG_RESTART, result.restarts[-1] if result.restarts else 0),
                 (REG_COMMIT, result.accepted[-1] if result.accepted else 0),
                 (REG_PARK, (result.parks[-1] & 0xFFFF) if result.parks else 0),
                 (REG_BURSTS, len(result.bursts)),
                 (REG_FALSE_ALARMS, result.false_alarms),
                 (REG_FADE_ONSETS, result.fade_onsets)]
        apb.extend((last, "R", base + offset, value) for offset, value in reads)

    write_lines_apb(os.path.join(directory, "apb.txt"), apb)
    spacing = max(s_min(sweep, units, build) for build in BUILDS)
    write_lines(os.path.join(directory, "spacing.txt"), None, [[spacing]])
    return results


def write_lines_apb(path, accesses):
    with open(path, "w") as out:
        out.write("# sample W addr data, or sample R addr expected\n")
        for sample, kind, address, value in accesses:
            out.write("%d %s %d %d\n" % (sample, kind, address, value))


# COMMAND LINE

def main(argv=None):
    parser = argparse.ArgumentParser(description="Write unit and top-level test vectors.")
    parser.add_argument("unit", choices=("chan", "dec", "top"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--case", help="one case; all cases in subfolders when omitted")
    args = parser.parse_args(argv)
    rng = np.random.default_rng(args.seed)

    if args.unit == "chan":
        cases = chan_cases(rng)
    elif args.unit == "dec":
        cases = dec_cases(rng)
    else:
        cases = top_cases(rng)
    names = [args.case] if args.case else sorted(cases)
    banks = coefficient_banks()
    for name in names:
        if name not in cases:
            parser.error("unknown case %r, choose from %s" % (name, ", ".join(sorted(cases))))
        directory = args.out if args.case else os.path.join(args.out, name)
        if args.unit == "chan":
            write_chan(directory, *cases[name])
        elif args.unit == "dec":
            write_dec(directory, cases[name])
        else:
            write_top(directory, cases[name], banks)
        print("%s %s: %s" % (args.unit, name, directory))


if __name__ == "__main__":
    main()
