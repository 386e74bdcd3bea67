RAD_K = 4
PWR_MASK = 0xFFFFFFFF


class Radiometer:
    """Power and fade detector of one channel from its restart."""

    def __init__(self, det_thr, fade_thr):
        self.det_thr = int(det_thr)
        self.fade_thr = int(fade_thr)
        self.p = 0
        self.present = 0

    def step(self, i, q):
        """One 4-sps sample; returns (present, level exponent)."""
        s = i * i + q * q
        self.p = (self.p + ((s - self.p) >> RAD_K)) & PWR_MASK
        if not self.present and self.p > self.det_thr:
            self.present = 1
        elif self.present and self.p < self.fade_thr:
            self.present = 0
        level = self.p.bit_length() - 1 if self.p else 0
        return self.present, level


def run(samples, det_thr, fade_thr):
    """(present, level) of every 4-sps sample (I, Q) of one channel."""
    radiometer = Radiometer(det_thr, fade_thr)
    return [radiometer.step(int(i), int(q)) for i, q in samples]
