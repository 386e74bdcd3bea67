from .frm import LOST, NO_POSTAMBLE

WIDTH = 32
MASK = (1 << WIDTH) - 1

# Counters by register name, per channel and global
BURST_COUNT = "BURST_COUNT"
FALSE_ALARMS = "FALSE_ALARMS"
FADE_ONSETS = "FADE_ONSETS"
DROP_COUNT = "DROP_COUNT"
OVERRUN_COUNT = "OVERRUN_COUNT"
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
        self.events = {}      # (channel or None, counter): sorted stamps
        self.busy = []        # (first, last) samples of every burst, open to closed
        self.marks = {}       # (channel or None, counter): samples of clears
        self.resets = []

    def add_channel(self, channel, result, dropped=(), shift=0, cut=None):
        """Events of one channel's model run; dropped holds the indices of dropped bursts.

        A dropped burst is not delivered, so it counts in DROP_COUNT and not in BURST_COUNT.
        Its end cause still counts as a false alarm, because false alarms count at the close. shift moves the run's stamps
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


def stalled_drops(results, quotas, release, queue_words=0):
    """Indices of the bursts, per channel, that a sink stalled from reset until the release
    sample drops.

    results and quotas map each channel to its model run and its quota in pages. A burst
    holds ceil(words / 16) pages, word 0 of its first page being reserved for the status
    word. An OPEN that would take the channel past its quota drops the burst, and so does a
    word that needs a page past it. The drain still moves queue_words words of the oldest
    bursts, status words included, into the output queue ahead of the stalled sink, and a
    page whose last word has moved is free again. A burst that opens before the release and
    closes after it has no defined outcome. Bursts that open after the release find the pool
    drained.

    A burst's later pages are charged at its close. That is exact while nothing drains
    between a burst's OPEN and its close, which a case must arrange.
    """
    events = []
    for ch, result in results.items():
        for n, (first, last) in enumerate(zip(result.open_stamps, result.close_stamps)):
            if first >= release:
                continue
            if last >= release:
                raise ValueError("channel %d burst %d is open when the sink is released" % (ch, n))
            events += [(first, 0, ch, n), (last, 1, ch, n)]
    held = {ch: 0 for ch in results}
    dropped = {ch: set() for ch in results}
    queued = []        # [channel, words, words moved, pages freed]
    room = queue_words
    for _, close, ch, n in sorted(events):
        words = len(results[ch].bursts[n])
        pages = -(-words // PAGE_WORDS)
        if n in dropped[ch]:
            continue
        if not close:
            if held[ch] + 1 > quotas[ch]:
                dropped[ch].add(n)
            continue
        if held[ch] + pages > quotas[ch]:
            dropped[ch].add(n)
            continue
        held[ch] += pages
        queued.append([ch, words, 0, 0])
        while queued and room:
            entry = queued[0]
            step = min(room, entry[1] - entry[2])
            room -= step
            entry[2] += step
            last_slot = entry[1] - 1
            read_slot = entry[2] - 1
            freed = sum(1 for page in range(-(-entry[1] // PAGE_WORDS))
                        if read_slot >= min(PAGE_WORDS * (page + 1) - 1, last_slot))
            held[entry[0]] -= freed - entry[3]
            entry[3] = freed
            if entry[2] == entry[1]:
                queued.pop(0)
    return dropped
