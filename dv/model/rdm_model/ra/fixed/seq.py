import numpy as np

# FRAME STATUS, as frame_status_e
DONE = 0
CAPPED = 1
FLUSHED = 2
CUT = 3
DROPPED = 4
SHORT = 5
RETUNE = 6

COUNT_MAX = 255


class SlotOrder:
    """Dirty slots, passes and the next visit of one frame in SIC."""

    def __init__(self, num_slots, i_max):
        self.num_slots = num_slots
        self.i_max = i_max
        self.dirty = np.ones(num_slots, dtype=bool)
        self.passes = 1
        self.slot = 0

    def mark(self, slot, touch_prev, touch_next):
        for s, flag in ((slot, True), (slot - 1, touch_prev), (slot + 1, touch_next)):
            if flag and 0 <= s < self.num_slots:
                self.dirty[s] = True

    def visit(self):
        self.dirty[self.slot] = False
        return self.slot

    def advance(self):
        """Choose the next visit after a step; returns None and the status when the frame ends."""
        above = np.flatnonzero(self.dirty[self.slot + 1:])
        if above.size:
            self.slot = self.slot + 1 + int(above[0])
            return True, None
        if not self.dirty.any():
            return False, DONE
        if self.passes < self.i_max:
            self.passes += 1
            self.slot = int(np.flatnonzero(self.dirty)[0])
            return True, None
        return False, CAPPED
