import argparse
import os

import numpy as np

from . import tx

CIC_ORDER = 4
CIC_DECIM = 8
FIR_RATE = tx.INPUT_RATE // CIC_DECIM
FIR_DECIM = {2400: 8, 4800: 4, 9600: 2}
TAPS_PER_DECIM = 32
BANK_TAPS = 256
COEF_BITS = 18
COEF_FRAC = 17

PASS_EDGE = 1.125     # times Rs, signal plus Doppler
PASS_FLOOR = 0.1      # passband weight beside the signal spectrum

# Stopband edge in Rs. The 32·D taps span 8 symbols at every rate, which leaves room for the
# edge at 1.375 Rs, where a neighbour at 2.5 Rs with Doppler of Rs/8 begins.
STOP_EDGE = 1.375
ADJACENT_SPACING = 2.5
ADJACENT_HALF_WIDTH = 1.0      # occupied band of the 100% RRC neighbour, either side, in Rs
ADJACENT_LEVEL_DB = 20.0
REJECTION_MIN_DB = 40.0
GRID = 4096


def num_taps(symbol_rate):
    return TAPS_PER_DECIM * FIR_DECIM[symbol_rate]


def cic_response(f):
    """CIC magnitude at f Hz, normalized to unit DC gain."""
    x = np.pi * np.asarray(f, dtype=float) / tx.INPUT_RATE
    num = np.sin(CIC_DECIM * x)
    den = CIC_DECIM * np.sin(x)
    ratio = np.where(np.abs(den) < 1e-12, 1.0, num / np.where(den == 0, 1, den))
    return np.abs(ratio) ** CIC_ORDER


def fir_response(taps, f):
    n = np.arange(len(taps)) - (len(taps) - 1) / 2.0
    return np.cos(2 * np.pi * np.outer(f, n) / FIR_RATE) @ np.asarray(taps, dtype=float)


def _adjacent_psd(f, symbol_rate, level_db=ADJACENT_LEVEL_DB):
    """Spectrum of a 100% RRC neighbour at the closest spacing, per unit wanted power,
    widened by the largest Doppler shift."""
    offset = np.abs(np.abs(f) - ADJACENT_SPACING * symbol_rate) / symbol_rate
    offset = np.maximum(offset - (PASS_EDGE - 1.0), 0.0)
    psd = np.where(offset < 1.0, np.cos(np.pi * offset / 2) ** 2, 0.0)
    return psd * 10.0 ** (level_db / 10.0)


def _signal_psd(f, symbol_rate, doppler=PASS_EDGE - 1.0):
    """Wanted RRC spectrum, widened by the largest Doppler shift."""
    offset = np.maximum(np.abs(f) / symbol_rate - doppler, 0.0)
    return np.where(offset < 1.0, np.cos(np.pi * offset / 2) ** 2, 0.0)


def design(symbol_rate, iterations=60, stop_edge=STOP_EDGE, adjacent_db=ADJACENT_LEVEL_DB,
           pass_floor=PASS_FLOOR, taps=None):
    """Droop-compensated lowpass of 32·D taps, unit DC gain, as floating-point taps.

    Weighted least squares on a dense grid, reweighted towards minimax
    (Lawson). Passband error is weighted by the wanted spectrum plus a floor,
    and the stopband by a flat floor plus a neighbour 20 dB up.
    """
    taps = num_taps(symbol_rate) if taps is None else taps
    f = np.linspace(0, FIR_RATE / 2, GRID)
    pass_band = f <= PASS_EDGE * symbol_rate
    stop_band = f >= stop_edge * symbol_rate
    desired = np.where(pass_band, 1.0 / cic_response(f), 0.0)
    desired /= desired[0]

    # type II basis, symmetric taps
    half = taps // 2
    n = np.arange(half) + 0.5
    basis = 2 * np.cos(2 * np.pi * np.outer(f, n) / FIR_RATE)
    use = pass_band | stop_band
    pass_weight = 1.0 if pass_floor is None else pass_floor + _signal_psd(f, symbol_rate)
    weight = (np.where(pass_band, pass_weight, 0.0)
              + np.where(stop_band, 1.0 + _adjacent_psd(f, symbol_rate, adjacent_db), 0.0))
    lawson = np.ones(GRID)
    for _ in range(iterations):
        w = (weight * lawson)[use]
        normal = basis[use].T @ (basis[use] * w[:, None])
        coef = np.linalg.solve(normal, basis[use].T @ (desired[use] * w))
        error = np.abs(basis @ coef - desired) * np.sqrt(weight)
        lawson = np.where(use, lawson * error, 0.0)
        lawson /= lawson[use].sum()
    full = np.concatenate([coef[::-1], coef])
    return full / full.sum()


def quantize(taps, dc_gain=1.0):
    """18-bit Q1.17 taps whose sum is round(dc_gain * 2^17)."""
    scaled = np.asarray(taps) * dc_gain * 2 ** COEF_FRAC
    fixed = np.round(scaled).astype(np.int64)
    size = fixed.size

    # put the rounding residue on the largest taps, keeping symmetry
    residue = int(round(dc_gain * 2 ** COEF_FRAC)) - int(fixed.sum())
    centre = np.argsort(-np.abs(scaled[:size // 2]))
    step = 1 if residue > 0 else -1
    i = 0
    while abs(residue) >= 2:
        k = centre[i % centre.size]
        fixed[k] += step
        fixed[size - 1 - k] += step
        residue -= 2 * step
        i += 1
    limit = 1 << (COEF_BITS - 1)
    if fixed.max() >= limit or fixed.min() < -limit:
        raise ValueError("tap out of 18-bit range")
    return fixed


def chain_gain(fixed_taps, f):
    """Power gain of CIC and FIR at f Hz, relative to the gain at DC."""
    taps = np.asarray(fixed_taps, dtype=float) / 2 ** COEF_FRAC
    chain = np.abs(fir_response(taps, f)) * cic_response(f)
    dc = abs(float(np.sum(taps)))
    return (chain / dc) ** 2


def rejection_db(fixed_taps, symbol_rate, points=4096):
    """Rejection of a neighbour's band, as the specification defines it.

    The wanted passband power gain is the mean power gain over |f| <= Rs
    weighted by the RRC spectrum, and the neighbour's band is 2.5 Rs +- Rs.
    """
    rs = float(symbol_rate)
    f_pass = np.linspace(0, rs, points)
    psd = np.cos(np.pi * f_pass / (2 * rs)) ** 2
    wanted = float(np.sum(psd * chain_gain(fixed_taps, f_pass)) / np.sum(psd))
    low = (ADJACENT_SPACING - ADJACENT_HALF_WIDTH) * rs
    high = (ADJACENT_SPACING + ADJACENT_HALF_WIDTH) * rs
    worst = float(chain_gain(fixed_taps, np.linspace(low, high, 8 * points)).max())
    return 10 * np.log10(wanted / worst)


def figures(fixed_taps, symbol_rate):
    """Passband ripple (dB, peak to peak after droop), stopband and neighbour figures."""
    f = np.linspace(0, FIR_RATE / 2, 8 * GRID)
    gain = chain_gain(fixed_taps, f)
    chain_db = 10 * np.log10(np.maximum(gain, 1e-24))
    pass_band = f <= PASS_EDGE * symbol_rate
    stop_band = f >= STOP_EDGE * symbol_rate

    # neighbour power after filtering, against the wanted signal
    signal_psd = np.where(f < symbol_rate, np.cos(np.pi * f / (2 * symbol_rate)) ** 2, 0.0)
    neighbour = _adjacent_psd(f, symbol_rate) / 10.0 ** (ADJACENT_LEVEL_DB / 10.0)
    interference = 10 * np.log10(np.sum(neighbour * gain) / np.sum(signal_psd * gain))
    return {
        "ripple_db": float(chain_db[pass_band].max() - chain_db[pass_band].min()),
        "stop_db": float(-chain_db[stop_band].max()),
        "rejection_db": float(rejection_db(fixed_taps, symbol_rate)),
        "interference_db": float(interference),
        "dc_gain": float(np.sum(fixed_taps) / 2.0 ** COEF_FRAC),
    }


def write_hex(path, fixed_taps, symbol_rate):
    with open(path, "w") as out:
        out.write("// generated by rdm_model.coeffs for %d sym/s, %d taps Q1.%d, do not edit\n"
                  % (symbol_rate, len(fixed_taps), COEF_FRAC))
        for tap in fixed_taps:
            out.write("%05x\n" % (int(tap) & ((1 << COEF_BITS) - 1)))


def read_hex(path):
    taps = []
    with open(path) as src:
        for line in src:
            line = line.strip()
            if not line or line.startswith("//"):
                continue
            value = int(line, 16)
            taps.append(value - (1 << COEF_BITS) if value >= 1 << (COEF_BITS - 1) else value)
    return np.array(taps, dtype=np.int64)


def coefficient_set(symbol_rate, dc_gain=1.0):
    return quantize(design(symbol_rate), dc_gain)


def main():
    parser = argparse.ArgumentParser(description="Write the channelizer FIR coefficient files.")
    default = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "dv", "tests", "cases")
    parser.add_argument("--out", default=os.path.normpath(default), help="output folder")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for rate in tx.SYMBOL_RATES:
        fixed = coefficient_set(rate)
        write_hex(os.path.join(args.out, "coeffs_%d.hex" % rate), fixed, rate)
        fig = figures(fixed, rate)
        print("%5d sym/s, %3d taps: ripple %.2f dB, stopband %.1f dB from %.3f Rs, "
              "rejection of a neighbour's band %.1f dB, neighbour at +%.0f dB leaves %.1f dB"
              % (rate, fixed.size, fig["ripple_db"], fig["stop_db"], STOP_EDGE,
                 fig["rejection_db"], ADJACENT_LEVEL_DB,
                 fig["interference_db"] + ADJACENT_LEVEL_DB))


if __name__ == "__main__":
    main()
