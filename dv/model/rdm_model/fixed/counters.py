from .frm import LOST, NO_POSTAMBLE

WIDTH = 32
MASK = (1 << WIDTH) - 1

# Register offsets: per channel from the channel base, global from 0
BURST_COUNT = 0x54
FALSE_ALARMS = 0x58
FADE_ONSETS = 0x5C
DROP_COUNT = 0x20
OVERRUN_COUNT = 0x24
CHANNEL_COUNTERS = (BURST_COUNT, FALSE_ALARMS, FADE_ONSETS)


class Counters:
    """Counter registers as the host reads them at quiet samples.

    Every event carries the input sample at which it happens (the stamp of the symbol that
    opens, closes or fades, or of the injection sample for a truncation), on the timeline of
    presented samples. A count is defined at a sample only when no event of the counter lies
    in the settle window before it and no burst is open, because the latency from an event
    to its increment is not specified. Reads and clears are asked for in sample order, and a
    read at the sample of a clear sees the count before it when it is asked for first.
    """

    def __init__(self):
        self.events = {}      # (channel or None, offset): sorted stamps
        self.busy = []        # (first, last) samples of every burst, open to closed
        self.marks = {}       # (channel or None, offset): samples of clears
        self.resets = []

    def add_channel(self, channel, result, dropped=(), shift=0, cut=None):
        """Events of one channel's model run; dropped holds the indices of dropped bursts.

        A dropped burst is not delivered and counts only in DROP_COUNT. Its end cause still
        counts as a false alarm, because the framer closed it. shift moves the run's stamps
        onto the presented timeline (a run started after a reset). A run that a reset cuts
        gives cut, the sample of the reset; a burst still open there is the caller's to add.
        """
        if result.open_at_end and cut is None:
            raise ValueError("channel %d ends inside a burst" % channel)
        kept = [n for n, stamp in enumerate(result.close_stamps)
                if cut is None or stamp + shift < cut]
        closes = [result.close_stamps[n] + shift for n in kept]
        opens = [result.open_stamps[n] + shift for n in kept]
        causes = [result.causes[n] for n in kept]
        onsets = [stamp + shift for stamp in result.onset_stamps
                  if cut is None or stamp + shift < cut]
        delivered = [stamp for n, stamp in enumerate(closes) if n not in dropped]
        alarms = [stamp for stamp, cause in zip(closes, causes) if cause in (NO_POSTAMBLE, LOST)]
        self._add((channel, BURST_COUNT), delivered)
        self._add((channel, FALSE_ALARMS), alarms)
        self._add((channel, FADE_ONSETS), onsets)
        self._add((None, DROP_COUNT), [closes[n] for n in dropped if n < len(closes)])
        self.busy += list(zip(opens, closes))
        for register in CHANNEL_COUNTERS:
            self.events.setdefault((channel, register), [])

    def add_burst(self, first, last):
        """A stretch in which the burst state is not known, such as a burst cut by a reset."""
        self.busy.append((first, last))

    def _add(self, key, stamps):
        self.events[key] = sorted(self.events.get(key, []) + list(stamps))

    def clear(self, key, sample):
        self.marks.setdefault(key, []).append(sample)

    def reset(self, sample):
        """Reset clears every counter; events before it are gone."""
        self.resets.append(sample)

    def since(self, key, sample):
        return max([0] + [m for m in self.marks.get(key, []) + self.resets if m <= sample])

    def value(self, key, sample):
        start = self.since(key, sample)
        return sum(1 for stamp in self.events.get(key, []) if start <= stamp < sample) & MASK

    def quiet(self, sample, settle):
        """No event within settle samples before the sample and no burst open at it."""
        for stamps in self.events.values():
            if any(sample - settle <= stamp < sample for stamp in stamps):
                return False
        return not any(first <= sample < last + settle for first, last in self.busy)

    def channels(self):
        return sorted({ch for ch, _ in self.events if ch is not None})


PAGE_WORDS = 16


def stalled_drops(result, quota, release):
    """Indices of the bursts that a sink stalled from reset until the release sample drops.

    Every burst closed before the release stays in the pool, so the channel holds its pages.
    An OPEN that would take the channel past its quota drops the burst, and so does a word
    that needs a page past it. A burst that opens before the release and closes after it has
    no defined outcome. Bursts that open after the release find the pool drained.
    """
    held = 0
    dropped = set()
    for n, (first, last) in enumerate(zip(result.open_stamps, result.close_stamps)):
        if first >= release:
            continue
        if last >= release:
            raise ValueError("burst %d is open when the sink is released" % n)
        pages = -(-len(result.bursts[n]) // PAGE_WORDS)
        if held + 1 > quota or held + pages > quota:
            dropped.add(n)
        else:
            held += pages
    return dropped
