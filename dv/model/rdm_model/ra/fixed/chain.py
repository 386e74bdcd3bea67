from dataclasses import dataclass, field

import numpy as np

from ...fixed import chan
from . import acc, fcol, out, receiver

FRAME_NUM_MASK = 0xFFFF
COUNT_MASK = 0xFF


@dataclass
class CarrierResult:
    carrier: int
    cfg: object
    frames: list = field(default_factory=list)      # fcol.Frame in start order
    results: dict = field(default_factory=dict)     # frame number: receiver.FrameResult
    packets: list = field(default_factory=list)
    items: list = field(default_factory=list)       # channelizer DATA items (stamp, I, Q)

    def counters(self):
        """Counter registers after every frame has left SIC, from zero."""
        done = list(self.results.values())
        judged = [j for r in done for j in r.judged]
        return {
            "FRAMES": len(done),
            "FRAMES_DROPPED": sum(1 for f in self.frames if f.bank is None),
            "CANDIDATES": len(judged),
            "BURSTS": len(self.packets),
            "ERRORS": sum(1 for j in judged if j.outcome in (acc.CRC, acc.HEADER)),
            "DUPLICATES": sum(1 for j in judged if j.outcome == acc.DUPLICATE),
            "CANCELLATIONS": sum(r.cancellations for r in done),
            "SINK_DROPS": 0,
            "SATURATIONS": sum(f.saturations for f in self.frames) + sum(r.sub_saturations
                                                                         for r in done),
        }

    def last_frame(self):
        """LAST_FRAME and LAST_COUNTS of the newest frame that left SIC or was dropped."""
        if not self.frames:
            return 0, 0
        frame = self.frames[-1]
        if frame.bank is None:
            return (frame.number & FRAME_NUM_MASK) | frame.status << 16, 0
        result = self.results[frame.number]
        counts = [min(v, COUNT_MASK) for v in (result.candidates, result.decodes,
                                                result.errors, result.duplicates)]
        value = ((result.number & FRAME_NUM_MASK) | result.status << 16 | result.passes << 24)
        return value, counts[0] | counts[1] << 8 | counts[2] << 16 | counts[3] << 24


def channel_items(samples, cfg, banks, inject=0):
    """DATA items (stamp, I, Q) of a carrier enabled with `cfg` by a marker at sample `inject`."""
    fields = {"ENABLE": cfg.enable, "RATE": cfg.rate, "BANK": cfg.bank, "FREQ": cfg.freq}
    items, _, _ = chan.run_channel(samples, [(inject, fields, 0)], {cfg.bank: banks[cfg.bank]})
    return np.array([item[1:] for item in items if item[0] == "DATA"],
                    dtype=np.int64).reshape(-1, 3)


def run_carrier(samples, marks, carrier, cfg, banks, inject=0):
    """The whole chain of one carrier, committed before sample `inject` from a disabled set."""
    result = CarrierResult(carrier, cfg)
    result.items = channel_items(samples, cfg, banks, inject)
    result.frames = fcol.collect(result.items, marks, cfg, retune=True)
    items = []
    for frame in result.frames:
        if frame.bank is None:
            continue
        frame_result = receiver.receive(frame.bank, cfg, frame.number)
        result.results[frame.number] = frame_result
        items.extend(frame_result.items)
    result.packets = out.packets(carrier, items)
    return result


def run(samples, marks, carriers, banks):
    """carriers: {carrier: cfg}. Returns {carrier: CarrierResult}."""
    samples = np.asarray(samples, dtype=np.int64).reshape(-1, 2)
    return {c: run_carrier(samples, marks, c, cfg, banks) for c, cfg in sorted(carriers.items())}
