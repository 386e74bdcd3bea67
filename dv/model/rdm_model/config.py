from dataclasses import dataclass, field

import numpy as np

RATE_CODES = {2400: 0, 4800: 1, 9600: 2}


@dataclass
class ChannelSet:
    """One channel's shadow set, with the rate in symbols per second."""
    symbol_rate: int = 9600
    freq_word: int = 0
    bank: int = 0
    enable: bool = True
    det_thr: int = 0
    fade_thr: int = 0
    acq_step: int = 2
    n_track: int = 4
    n_max: int = 64
    fade_step: int = 8
    rows: int = 16
    cols: int = 8
    max_blocks: int = 4
    sync: tuple = ()
    sync_thr: int = 10          # sixteenths
    postamble: tuple = ()
    post_thr: int = 10
    post_win: int = 2
    fade_limit: int = 200       # symbols
    coefficients: np.ndarray = field(default=None, repr=False)

    def words(self):
        """Shadow words 0 to 11 as the host writes them."""
        def pack(symbols):
            value = 0
            for i, q in enumerate(symbols):
                value |= (int(q) & 3) << (2 * i)
            return value & 0xFFFFFFFF, (value >> 32) & 0xFFFFFFFF

        sync_lo, sync_hi = pack(self.sync)
        post_lo, post_hi = pack(self.postamble)
        return [
            int(self.enable) | (RATE_CODES[self.symbol_rate] << 1) | (self.bank << 4),
            self.freq_word & 0xFFFFFFFF,
            self.det_thr & 0xFFFFFFFF,
            self.fade_thr & 0xFFFFFFFF,
            self.acq_step | (self.n_track << 8) | (self.n_max << 16) | (self.fade_step << 26),
            self.rows | (self.cols << 8) | (self.max_blocks << 16),
            len(self.sync) | (self.sync_thr << 8),
            len(self.postamble) | (self.post_thr << 8) | (self.post_win << 16)
            | (self.fade_limit << 20),
            sync_lo, sync_hi, post_lo, post_hi,
        ]


def nominal_power(level_dbfs):
    """Radiometer level p of a channel at the input level, before noise.

    Chain gain is the CORDIC gain over 4 (mixer, then CIC with gain 4096 and
    a shift of 14), with the FIR at unit DC gain.
    """
    cordic_gain = 1.6467602581210654
    amplitude = 32768.0 * 10.0 ** (level_dbfs / 20.0) * cordic_gain / 4.0
    return amplitude ** 2
