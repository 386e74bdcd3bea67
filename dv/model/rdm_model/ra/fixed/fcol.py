from dataclasses import dataclass, field

import numpy as np

from ...fixed.arith import rnd_array
from . import seq

STORE_W = 12
FRAME_NUM_MASK = 0xFFFF


@dataclass
class Frame:
    """A frame started by the collector. bank is None for a frame dropped with its status."""
    number: int
    status: int
    first_stamp: int
    cfg: object
    bank: np.ndarray = field(default=None, repr=False)
    saturations: int = 0


def store(rails, shift):
    """(stored samples, count of samples where either rail saturated)."""
    rounded = rnd_array(rails, shift)
    limit = 1 << (STORE_W - 1)
    clipped = np.clip(rounded, -limit, limit - 1)
    saturated = np.any(clipped != rounded, axis=1)
    return clipped, int(np.count_nonzero(saturated))


def collect(items, marks, cfg, retune=True):
    """Frames of one carrier whose active set `cfg` is in force from before the first item.

    items are (stamp, I, Q) rows of the channelizer's DATA items in order, marks the stamps of
    the marked input samples. With retune the first frame started is dropped as RETUNE, as
    after the commit that enabled the carrier. The sequencer is taken to return every bank in
    time, so no frame is DROPPED; the cases keep their sample spacing at or above the one the
    specification gives for that.
    """
    items = np.asarray(items, dtype=np.int64).reshape(-1, 3)
    marks = sorted(int(m) for m in marks)
    length = cfg.frame_samples
    frames = []
    number = 0
    pending_retune = retune
    latched = None
    next_mark = 0
    current = None           # (frame, first item index)

    for index in range(items.shape[0]):
        stamp = int(items[index, 0])
        while next_mark < len(marks) and marks[next_mark] <= stamp:
            latched = marks[next_mark] + cfg.offset
            next_mark += 1

        starts = latched is not None and stamp >= latched
        if current is not None and starts:
            current[0].status = seq.SHORT
            frames.append(current[0])
            current = None
        if current is None and starts:
            latched = None
            frame = Frame(number & FRAME_NUM_MASK, seq.DONE, stamp, cfg)
            number += 1
            if pending_retune:
                pending_retune = False
                frame.status = seq.RETUNE
                frames.append(frame)
                continue
            current = (frame, index)
        if current is not None and index - current[1] == length - 1:
            frame, first = current
            frame.bank, frame.saturations = store(items[first:index + 1, 1:], cfg.shift)
            frames.append(frame)
            current = None
    return frames
