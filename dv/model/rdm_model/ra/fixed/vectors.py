"""Expected values for the detector and canceller testbenches, and the frames they run on.

Banks are int64 arrays of shape (N_S·L_S·4, 2) holding the stored I and Q (12-bit signed).
A configuration is a config.CarrierSet (ra_cfg_t), a candidate a config.Candidate (cand_t);
both have packed() for the bit vector the interfaces carry.
"""
import argparse
import os

import numpy as np

from .. import air, traffic
from . import can, config, det


# FRAMES

def stored_bank(frame, scale, noise=True):
    """A traffic.StoredFrame as a bank: samples (or the clean sum) times scale, rounded, 12 bits."""
    x = (frame.samples if noise else frame.clean) * scale
    rails = np.stack([np.round(x.real), np.round(x.imag)], axis=1).astype(np.int64)
    return np.clip(rails, -2048, 2047)


def random_bank(rng, cfg):
    """A bank of full-range random samples, for address and saturation corners."""
    return rng.integers(-2048, 2048, (cfg.frame_samples, 2), dtype=np.int64)


def frame_with_bursts(rng, fmt, bursts, esn0_db=30.0, scale=40.0):
    """(bank, draw) of a frame holding the given traffic bursts, with noise of unit power scaled.

    scale is the stored value of unit noise amplitude, so a burst's peak sits near
    scale·10^(Es/N0/20) counts.
    """
    draw = traffic.FrameDraw(fmt, bursts)
    frame = traffic.synthesize_stored(draw, rng, esn0_db=esn0_db)
    return stored_bank(frame, scale), frame


# DETECTOR

def det_expected(bank, cfg, slot):
    """One slot visit of the detector.

    Inputs: bank, cfg, slot. Returns {"count": 0..2, "cand": [Candidate, Candidate]} with an all
    zero Candidate past count, as visit.cand carries them.
    """
    found = det.detect(bank, cfg, slot)
    zero = config.Candidate(0, 0, 0)
    return {"count": len(found), "cand": (found + [zero, zero])[:det.CAND_MAX]}


def det_window(cfg, slot):
    """(first address, count) of the samples the detector reads for a slot, in order."""
    return 4 * cfg.slot_len * slot - 18, 8 * cfg.guard + 4 * cfg.sync_len + 33


# CANCELLER

def can_expected(bank, cfg, slot, twin, cand, bits):
    """One canceller command.

    Inputs: bank before the command, cfg, own slot, twin slot or None, the detector's
    candidate and the payload bits (P = 2·(R·C − 2) values of 0 or 1). Returns
    {"bank": the bank after both subtractions, "refined": Candidate (metric unchanged),
    "touch_prev", "touch_next", "twin_touch_prev", "twin_touch_next": flags,
    "cancels": copies subtracted, "sub_sat": samples that clipped, "spans": [(slot, n_lo,
    n_hi, tau)] in the order written}.
    """
    after = np.array(bank, dtype=np.int64, copy=True)
    outcome = can.cancel(after, cfg, slot, twin, cand, np.asarray(bits, dtype=np.uint8))
    flags = {"touch_prev": False, "touch_next": False, "twin_touch_prev": False,
             "twin_touch_next": False}
    for index, (_, prev, following) in enumerate(outcome.touched):
        prefix = "" if index == 0 else "twin_"
        flags[prefix + "touch_prev"] = bool(prev)
        flags[prefix + "touch_next"] = bool(following)
    refined = config.Candidate(cand.metric, outcome.refined.freq, outcome.refined.pos)
    return dict(bank=after, refined=refined, cancels=outcome.replicas,
                sub_sat=outcome.saturations, spans=outcome.spans, **flags)


def can_case(rng, fmt, slots=(1, 2), esn0_db=30.0, scale=40.0, delta=None, offset=None,
             power_db=0.0):
    """A frame with one burst in `slots` and the command that cancels it.

    Returns (bank, cfg, slot, twin, cand, bits). The candidate is the detector's on the own
    slot (the first slot), or the true timing rounded when the detector finds nothing.
    """
    burst = traffic.make_burst(fmt, rng, slots, delta=delta, offset=offset, power_db=power_db)
    bank, _ = frame_with_bursts(rng, fmt, [burst], esn0_db, scale)
    cfg = config.from_format(fmt)
    slot = burst.slots[0]
    twin = burst.slots[1] if len(burst.slots) > 1 else None
    found = det.detect(bank, cfg, slot)
    if found:
        cand = found[0]
    else:
        cand = config.Candidate(0, int(round(burst.offset * 65536)),
                                int(round(64 * burst.start(fmt, 0))))
    return bank, cfg, slot, twin, cand, burst.payload


# FILES

def write_bank(path, bank):
    np.savetxt(path, np.asarray(bank, dtype=np.int64), fmt="%d", header="I Q")


def write_can_case(directory, bank, cfg, slot, twin, cand, bits):
    """Files of one canceller case: bank_in.txt, bank_out.txt, command.txt, bits.txt, result.txt."""
    os.makedirs(directory, exist_ok=True)
    expected = can_expected(bank, cfg, slot, twin, cand, bits)
    write_bank(os.path.join(directory, "bank_in.txt"), bank)
    write_bank(os.path.join(directory, "bank_out.txt"), expected["bank"])
    with open(os.path.join(directory, "command.txt"), "w") as out:
        out.write("# cfg (ra_cfg_t) slot twin_valid twin_slot cand (cand_t), hex\n")
        out.write("%x %x %x %x %x\n" % (cfg.packed(), slot, int(twin is not None),
                                        twin if twin is not None else 0, cand.packed()))
    bits_value = sum(int(b) << n for n, b in enumerate(bits))
    with open(os.path.join(directory, "bits.txt"), "w") as out:
        out.write("# payload bits, bit b in bit b, hex\n%x\n" % bits_value)
    with open(os.path.join(directory, "result.txt"), "w") as out:
        out.write("# refined (cand_t) touch_prev touch_next twin_touch_prev twin_touch_next "
                  "cancels sub_sat, hex\n")
        out.write("%x %d %d %d %d %d %d\n" % (
            expected["refined"].packed(), expected["touch_prev"], expected["touch_next"],
            expected["twin_touch_prev"], expected["twin_touch_next"], expected["cancels"],
            expected["sub_sat"]))
    return expected


def write_det_case(directory, bank, cfg, slots):
    """Files of detector visits: bank.txt, then visits.txt with one line per slot."""
    os.makedirs(directory, exist_ok=True)
    write_bank(os.path.join(directory, "bank.txt"), bank)
    with open(os.path.join(directory, "visits.txt"), "w") as out:
        out.write("# cfg (ra_cfg_t) slot count cand0 cand1 (cand_t), hex\n")
        for slot in slots:
            expected = det_expected(bank, cfg, slot)
            out.write("%x %x %x %x %x\n" % (cfg.packed(), slot, expected["count"],
                                            expected["cand"][0].packed(),
                                            expected["cand"][1].packed()))


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write detector or canceller vectors.")
    parser.add_argument("unit", choices=("det", "can"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    rng = np.random.default_rng(args.seed)
    fmt = air.FrameFormat(symbol_rate=9600, num_slots=4, slot_length=64, guard=4, rows=8,
                          cols=5, replicas=2, sync=air.STANDARD_SYNC[:16])
    if args.unit == "can":
        write_can_case(args.out, *can_case(rng, fmt))
    else:
        bursts = [traffic.make_burst(fmt, rng, (0, 2)), traffic.make_burst(fmt, rng, (2, 3))]
        bank, _ = frame_with_bursts(rng, fmt, bursts)
        write_det_case(args.out, bank, config.from_format(fmt), range(fmt.num_slots))


if __name__ == "__main__":
    main()
