from dataclasses import dataclass, field

import numpy as np

from ...fixed import dec
from . import acc, can, dem, det
from .seq import DONE, FLUSHED, SlotOrder


@dataclass
class Judged:
    """One decoded candidate."""
    slot: int
    pass_number: int
    cand: object
    outcome: int
    bits: np.ndarray = field(repr=False)
    twin: object = None
    refined: object = None


@dataclass
class FrameResult:
    number: int
    status: int = DONE
    passes: int = 0
    visits: list = field(default_factory=list)          # (pass, slot, candidates)
    judged: list = field(default_factory=list)
    items: list = field(default_factory=list)           # output items of the accepted bursts
    cancellations: int = 0
    sub_saturations: int = 0
    bank: np.ndarray = field(default=None, repr=False)  # the bank after SIC

    @property
    def candidates(self):
        return sum(len(c) for _, _, c in self.visits)

    def count(self, outcome):
        return sum(1 for j in self.judged if j.outcome == outcome)

    @property
    def decodes(self):
        return self.count(acc.OK)

    @property
    def errors(self):
        return self.count(acc.CRC) + self.count(acc.HEADER)

    @property
    def duplicates(self):
        return self.count(acc.DUPLICATE)

    @property
    def accepted(self):
        return [j for j in self.judged if j.outcome == acc.OK]


def decode(cells, cfg):
    """Decoder items (bits, fade, mismatch) of one block."""
    return list(zip(*(x.tolist() for x in dec.decode_block(cells, cfg.rows, cfg.cols))))


def receive(bank, cfg, number, flush_after=None):
    """SIC of one frame, on a copy of bank ((N_S·L_S·4, 2) of stored I and Q).

    flush_after ends SIC with FLUSHED after that many steps.
    """
    bank = np.array(bank, dtype=np.int64, copy=True)
    result = FrameResult(number)
    acceptor = acc.Acceptor(cfg.replicas, cfg.num_slots)
    order = SlotOrder(cfg.num_slots, cfg.i_max)
    steps = 0
    while True:
        if flush_after is not None and steps >= flush_after:
            result.status = FLUSHED
            result.passes = order.passes if steps else 0
            break
        slot = order.visit()
        steps += 1
        candidates = det.detect(bank, cfg, slot)
        result.visits.append((order.passes, slot, candidates))
        for cand in candidates:
            visit_candidate(bank, cfg, number, slot, order.passes, cand, acceptor, order, result)
        going, status = order.advance()
        if not going:
            result.status = status
            result.passes = order.passes
            break
    result.bank = bank
    return result


def visit_candidate(bank, cfg, number, slot, pass_number, cand, acceptor, order, result):
    cells = dem.demodulate(bank, cfg, cand)
    decoded = decode(cells, cfg)
    bits = np.array([(u >> b) & 1 for u, _, _ in decoded for b in (0, 1)], dtype=np.uint8)
    outcome, twin = acceptor.judge(bits, slot)
    judged = Judged(slot, pass_number, cand, outcome, bits, twin)
    result.judged.append(judged)
    if outcome != acc.OK:
        return

    words = acc.info_words(number, slot, acc.header_value(bits), pass_number,
                           cand.pos - slot * cfg.slot_len * 64, cand.freq)
    result.items.extend(acc.replay(words, decoded))

    outcome = can.cancel(bank, cfg, slot, twin, cand, bits)
    judged.refined = outcome.refined
    result.cancellations += outcome.replicas
    result.sub_saturations += outcome.saturations
    for copy_slot, prev, following in outcome.touched:
        order.mark(copy_slot, prev, following)
