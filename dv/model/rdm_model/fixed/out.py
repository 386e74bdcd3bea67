from .frm import TRUNCATED

TUSER_START = 1 << 6
TUSER_END = 1 << 7
TUSER_TRUNCATED = 1 << 8
TUSER_FADE = 1 << 9
QUALITY_SHIFT = 10
SYMBOLS_PER_WORD = 16


def burst_words(channel, cause, symbols, dropped=0):
    """A burst as (tdata, tuser, tlast) words; symbols are (bits, fade, mismatch)."""
    truncated = TUSER_TRUNCATED if cause == TRUNCATED else 0
    status = ((2 * len(symbols)) & 0xFFFF) | (channel << 16) | (cause << 22) | (dropped << 24)
    words = [[status, channel | TUSER_START | truncated]]
    for first in range(0, len(symbols), SYMBOLS_PER_WORD):
        group = symbols[first:first + SYMBOLS_PER_WORD]
        data = 0
        for n, (bits, _, _) in enumerate(group):
            data |= bits << (2 * n)
        fade = TUSER_FADE if any(f for _, f, _ in group) else 0
        quality = min(sum(m for _, _, m in group), 7)
        words.append([data, channel | truncated | fade | (quality << QUALITY_SHIFT)])
    words[-1][1] |= TUSER_END
    return [(data, user, int(n == len(words) - 1)) for n, (data, user) in enumerate(words)]


class Packer:
    """Output packing of one channel with a live sink (no burst is dropped)."""

    def __init__(self, channel):
        self.channel = channel
        self.symbols = None
        self.bursts = []
        self.causes = []
        self.applies = 0

    def item(self, item):
        kind = item[0]
        if kind == "OPEN":
            self.symbols = []
        elif kind == "PAY":
            if self.symbols is not None:
                self.symbols.append(item[1:4])
        elif kind == "CLOSE":
            self.bursts.append(burst_words(self.channel, item[1], self.symbols or []))
            self.causes.append(item[1])
            self.symbols = None
        elif kind == "APPLY":
            self.symbols = None
            self.applies += 1
        return self


def pack(channel, items):
    packer = Packer(channel)
    for item in items:
        packer.item(item)
    return packer.bursts


DROPPED_BIT = 1 << 24


def drop(bursts, lost):
    """The bursts a sink receives when the bursts at the indices in lost are dropped.

    A dropped burst leaves nothing, and the next burst of the channel that is kept carries
    the dropped flag in its status word, across any number of applies.
    """
    kept = []
    flag = 0
    for index, burst in enumerate(bursts):
        if index in lost:
            flag = DROPPED_BIT
            continue
        status, user, last = burst[0]
        kept.append([(status | flag, user, last)] + list(burst[1:]))
        flag = 0
    return kept
