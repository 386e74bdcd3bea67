from dataclasses import dataclass, fields, replace

from ...fixed import shadow
from .. import air

# ra_cfg_t, most significant field first
CFG_FIELDS = (("enable", 1), ("rate", 2), ("bank", 2), ("quota", 8), ("freq", 32),
              ("num_slots", 5), ("slot_len", 8), ("guard", 4), ("i_max", 4), ("offset", 24),
              ("rows", 5), ("cols", 5), ("replicas", 2), ("seg", 3), ("sync_len", 6),
              ("det_thr", 8), ("shift", 4), ("sync", 64))
CFG_W = sum(width for _, width in CFG_FIELDS)

# cand_t
METRIC_W = 16
FREQ_W = 16
POS_W = 18
CAND_W = METRIC_W + FREQ_W + POS_W

# Shadow words: (field, lsb, width) each
SHADOW_LAYOUT = (
    (("enable", 0, 1), ("rate", 1, 2), ("bank", 4, 2), ("quota", 8, 8)),
    (("freq", 0, 32),),
    (("num_slots", 0, 5), ("slot_len", 8, 8), ("guard", 16, 4), ("i_max", 24, 4)),
    (("offset", 0, 24),),
    (("rows", 0, 5), ("cols", 8, 5), ("replicas", 16, 2), ("seg", 24, 3)),
    (("sync_len", 0, 6), ("det_thr", 8, 8), ("shift", 16, 4)),
    (("sync_lo", 0, 32),),
    (("sync_hi", 0, 32),),
)


@dataclass(frozen=True)
class CarrierSet:
    """One carrier's set, as ra_cfg_t."""
    enable: int = 0
    rate: int = 2
    bank: int = 0
    quota: int = 0
    freq: int = 0
    num_slots: int = 2
    slot_len: int = 48
    guard: int = 0
    i_max: int = 1
    offset: int = 0
    rows: int = 0
    cols: int = 0
    replicas: int = 1
    seg: int = 3
    sync_len: int = 16
    det_thr: int = 0
    shift: int = 0
    sync: int = 0

    @property
    def frame_symbols(self):
        return self.num_slots * self.slot_len

    @property
    def frame_samples(self):
        return 4 * self.frame_symbols

    @property
    def block_length(self):
        return self.rows * self.cols

    @property
    def burst_length(self):
        return self.sync_len + self.rows * self.cols

    @property
    def symbol_rate(self):
        return shadow.RATES[self.rate]

    def sync_values(self):
        return [(self.sync >> (2 * k)) & 3 for k in range(self.sync_len)]

    def packed(self):
        value = 0
        for name, width in CFG_FIELDS:
            value = (value << width) | (getattr(self, name) & ((1 << width) - 1))
        return value

    def shadow_words(self):
        values = {f.name: getattr(self, f.name) for f in fields(self)}
        values["sync_lo"] = self.sync & 0xFFFFFFFF
        values["sync_hi"] = self.sync >> 32
        words = []
        for layout in SHADOW_LAYOUT:
            word = 0
            for name, lsb, width in layout:
                word |= (values[name] & ((1 << width) - 1)) << lsb
            words.append(word)
        return words


def unpack(value):
    out = {}
    for name, width in reversed(CFG_FIELDS):
        out[name] = value & ((1 << width) - 1)
        value >>= width
    return CarrierSet(**out)


def sync_word(values):
    return sum((int(q) & 3) << (2 * k) for k, q in enumerate(values))


def from_format(fmt, **overrides):
    """The set of an air-interface frame format, enabled."""
    base = dict(enable=1, rate=shadow.RATE_CODE[fmt.symbol_rate], bank=0, quota=8,
                num_slots=fmt.num_slots, slot_len=fmt.slot_length, guard=fmt.guard, i_max=4,
                rows=fmt.rows, cols=fmt.cols, replicas=fmt.replicas, seg=7,
                sync_len=fmt.sync_length, det_thr=192, shift=4, sync=sync_word(fmt.sync))
    base.update(overrides)
    return CarrierSet(**base)


def to_format(cfg):
    return air.FrameFormat(symbol_rate=cfg.symbol_rate, num_slots=cfg.num_slots,
                           slot_length=cfg.slot_len, guard=cfg.guard,
                           sync=tuple(cfg.sync_values()), rows=cfg.rows, cols=cfg.cols,
                           replicas=cfg.replicas)


# CANDIDATES

@dataclass(frozen=True)
class Candidate:
    metric: int
    freq: int       # signed, 2^-16 cycle a symbol
    pos: int        # first symbol's peak, 1/64 symbol from the frame start

    def packed(self):
        return ((self.metric & 0xFFFF) << (FREQ_W + POS_W) | (self.freq & 0xFFFF) << POS_W
                | (self.pos & ((1 << POS_W) - 1)))


def unpack_candidate(value):
    pos = value & ((1 << POS_W) - 1)
    freq = (value >> POS_W) & 0xFFFF
    metric = value >> (POS_W + FREQ_W)
    return Candidate(metric, freq - (1 << 16) if freq >> 15 else freq, pos)


__all__ = ["CarrierSet", "Candidate", "replace", "unpack", "unpack_candidate", "from_format",
           "to_format", "sync_word", "CFG_W", "CAND_W"]
