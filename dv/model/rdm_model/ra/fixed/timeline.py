import copy
from dataclasses import dataclass, field

import numpy as np

from . import acc, admit, fcol, out, receiver, seq
from .config import CarrierSet

FRAME_NUM_MASK = 0xFFFF
COUNT_MASK = 0xFF
MARGIN = 32           # input samples kept between a host event and a frame boundary
INJECTION_DELAY = 128  # input samples from the last stored sample of the frame a commit waited
                       # for to its injection sample


class TimelineError(Exception):
    """A host event too close to a frame boundary for its outcome to be stated."""


@dataclass
class HostEvent:
    """An accepted COMMIT or FLUSH of a carrier, made before input sample `sample`.

    A COMMIT made while a frame is collected applies at that frame's end, and when it changes a
    channelizer field its injection sample is INJECTION_DELAY input samples after the frame's
    last stored sample. Otherwise the set applies at once and `sample` is the injection sample.
    """
    sample: int
    cfg: CarrierSet
    flush: bool = False
    sic_window: int = 0      # input samples before `sample` in which a frame may still be in SIC


@dataclass
class Uncertain:
    """A frame whose outcome depends on cycle timing: one FrameResult per alternative, flushed
    after 0, 1, .. steps, flushed in its last step, and not flushed."""
    number: int
    options: list


@dataclass
class Timeline:
    carrier: int
    frames: list = field(default_factory=list)       # fcol.Frame, start order
    ends: dict = field(default_factory=dict)         # frame number: stamp of its last sample
    results: dict = field(default_factory=dict)      # frame number: receiver.FrameResult
    uncertain: list = field(default_factory=list)    # Uncertain, at most one per flush
    applies: list = field(default_factory=list)      # (sample, cfg, retune)
    injections: list = field(default_factory=list)   # (sample, channelizer fields, flush)

    def frame_results(self, choice=None):
        """Frame results with the uncertain frames taken as choice[i] (the first by default)."""
        results = dict(self.results)
        for index, item in enumerate(self.uncertain):
            pick = 0 if choice is None else choice[index]
            results[item.number] = item.options[pick]
        return results

    def packet_groups(self, choice=None):
        """(frame number, packets) in delivery order."""
        results = self.frame_results(choice)
        groups = []
        for frame in self.frames:
            if frame.bank is None:
                continue
            result = results[frame.number]
            groups.append((frame.number, out.packets(self.carrier, result.items)))
        return groups

    def packets(self, choice=None):
        items = []
        results = self.frame_results(choice)
        for frame in self.frames:
            if frame.bank is not None:
                items.extend(results[frame.number].items)
        return out.packets(self.carrier, items)


def chan_fields(cfg):
    return {"ENABLE": cfg.enable, "RATE": cfg.rate, "BANK": cfg.bank, "FREQ": cfg.freq & 0xFFFFFFFF}


def injections(events):
    """Channelizer markers of the events as if each applied at its own sample: the first guess
    of run, which collect then corrects."""
    active = admit.RESET_SET
    out_list = []
    for event in events:
        if admit.chan_fields(event.cfg) != admit.chan_fields(active):
            out_list.append((event.sample, chan_fields(event.cfg), int(event.flush)))
        active = event.cfg
    return out_list


def channel_items(samples, marks, banks):
    """DATA items (stamp, I, Q) of a carrier for its channelizer markers."""
    from ...fixed import chan
    if not marks:
        return np.zeros((0, 3), dtype=np.int64)
    used = {fields["BANK"]: banks[fields["BANK"]] for _, fields, _ in marks if fields["ENABLE"]}
    items, _, _ = chan.run_channel(samples, marks, used)
    return np.array([item[1:] for item in items if item[0] == "DATA"],
                    dtype=np.int64).reshape(-1, 3)


def collect(items, marks, events, carrier=0):
    """Frames of one carrier under a sequence of host events: (fcol.Frame list, end stamps,
    applies, channelizer markers as (injection sample, fields, flush))."""
    items = np.asarray(items, dtype=np.int64).reshape(-1, 3)
    marks = sorted(int(m) for m in marks)
    events = sorted(events, key=lambda e: e.sample)
    active = admit.RESET_SET
    frames, ends, applies, markers = [], {}, [], []
    number = 0
    pending_retune = False
    latched = None
    next_mark = 0
    next_event = 0
    deferred = None
    last_end = None
    due = None          # injection sample of the last marker
    held = None         # a flush waiting for the marker of sample `due`
    current = None      # (frame, first item index)

    def apply(event, sample, injection):
        nonlocal active, pending_retune, latched, number, due
        changed = admit.chan_fields(event.cfg) != admit.chan_fields(active)
        if changed:
            pending_retune = True
            markers.append((injection, chan_fields(event.cfg), int(event.flush)))
            due = injection
        active = event.cfg
        if not active.enable:
            latched = None
            number = 0
        applies.append((sample, active, changed))

    def host_event(event):
        nonlocal current, deferred, held
        if last_end is not None and 0 <= event.sample - last_end < MARGIN:
            raise TimelineError("carrier %d: event at %d is %d samples after a frame end"
                                % (carrier, event.sample, event.sample - last_end))
        if current is not None and event.sample - current[0].first_stamp <= MARGIN:
            raise TimelineError("carrier %d: event at %d is %d samples after a frame start"
                                % (carrier, event.sample, event.sample - current[0].first_stamp))
        # A marker still due refuses a commit and holds off the apply of a flush. The marker
        # issues in the sweep of sample `due`, which ends before the next sample is accepted,
        # so the held flush injects at due + 1.
        waits = due is not None and event.sample <= due
        if waits and (not event.flush or held is not None):
            raise TimelineError("carrier %d: event at %d while the marker of sample %d is due"
                                % (carrier, event.sample, due))
        if event.flush:
            deferred = None
            if current is not None:
                current[0].status = seq.CUT
                frames.append(current[0])
                current = None
            if waits:
                held = event
            else:
                apply(event, event.sample, event.sample)
        elif current is not None:
            deferred = event
        else:
            apply(event, event.sample, event.sample)

    def advance(stamp):
        nonlocal next_mark, next_event, latched, held
        while True:
            if held is not None and due + 1 <= stamp:
                event, held = held, None
                apply(event, due + 1, due + 1)
                continue
            mark = marks[next_mark] if next_mark < len(marks) else None
            event = events[next_event] if next_event < len(events) else None
            if event is not None and event.sample <= stamp and (mark is None or event.sample <= mark):
                next_event += 1
                host_event(event)
            elif mark is not None and mark <= stamp:
                next_mark += 1
                if active.enable:
                    latched = mark + active.offset
            else:
                return

    for index in range(items.shape[0]):
        stamp = int(items[index, 0])
        advance(stamp)
        starts = latched is not None and stamp >= latched
        if current is not None and starts:
            current[0].status = seq.SHORT
            frames.append(current[0])
            current = None
        if current is None and starts:
            if next_event > 0 and stamp - events[next_event - 1].sample < MARGIN:
                raise TimelineError("carrier %d: frame start at %d is within %d samples of an event"
                                    % (carrier, stamp, MARGIN))
            latched = None
            frame = fcol.Frame(number & FRAME_NUM_MASK, seq.DONE, stamp, active)
            number += 1
            if pending_retune:
                pending_retune = False
                frame.status = seq.RETUNE
                frames.append(frame)
                continue
            current = (frame, index)
        if current is not None and index - current[1] == current[0].cfg.frame_samples - 1:
            frame, first = current
            frame.bank, frame.saturations = fcol.store(items[first:index + 1, 1:], frame.cfg.shift)
            frames.append(frame)
            ends[frame.number] = stamp
            last_end = stamp
            current = None
            if deferred is not None:
                apply(deferred, stamp + 1, stamp + INJECTION_DELAY)
                deferred = None
    advance(1 << 62)
    return frames, ends, applies, markers


def run(samples, marks, carrier, events, banks):
    """Collector and SIC of one carrier under host events; flushed frames become Uncertain."""
    samples = np.asarray(samples, dtype=np.int64).reshape(-1, 2)

    # A commit that waits for a frame injects after that frame's end, which the items decide,
    # so the markers are guessed at the events and corrected until they settle.
    guess = injections(events)
    for _ in range(len(events) + 2):
        items = channel_items(samples, guess, banks)
        frames, ends, applies, markers = collect(items, marks, events, carrier)
        if markers == guess:
            break
        guess = markers
    else:
        raise TimelineError("carrier %d: the injection samples do not settle" % carrier)
    timeline = Timeline(carrier, frames, ends, applies=applies, injections=markers)
    flushes = [e for e in events if e.flush]
    for frame in frames:
        if frame.bank is None:
            continue
        full = receiver.receive(frame.bank, frame.cfg, frame.number)
        end = ends[frame.number]
        hit = [e for e in flushes if end < e.sample <= end + e.sic_window]
        if not hit:
            timeline.results[frame.number] = full
            continue
        steps = len(full.visits)
        last = copy.copy(full)
        last.status = seq.FLUSHED
        options = [receiver.receive(frame.bank, frame.cfg, frame.number, flush_after=k)
                   for k in range(steps)] + [last, full]
        timeline.uncertain.append(Uncertain(frame.number, options))
    return timeline


# COUNTERS AND INTERRUPT

COUNTER_NAMES = ("FRAMES", "FRAMES_DROPPED", "CANDIDATES", "BURSTS", "ERRORS", "DUPLICATES",
                 "CANCELLATIONS", "SINK_DROPS", "SATURATIONS")


def counters(timeline, choice=None, sink_drops=0, since=None):
    """Counter registers once every frame has left SIC, counting from zero (or from the
    frames that start at or after stamp `since`)."""
    results = timeline.frame_results(choice)
    frames = [f for f in timeline.frames if since is None or f.first_stamp >= since]
    done = [results[f.number] for f in frames if f.bank is not None]
    judged = [j for r in done for j in r.judged]
    packets = sum(len(out.packets(timeline.carrier, r.items)) for r in done)
    return {
        "FRAMES": len(done),
        "FRAMES_DROPPED": sum(1 for f in frames if f.bank is None),
        "CANDIDATES": len(judged),
        "BURSTS": packets - sink_drops,
        "ERRORS": sum(1 for j in judged if j.outcome in (acc.CRC, acc.HEADER)),
        "DUPLICATES": sum(1 for j in judged if j.outcome == acc.DUPLICATE),
        "CANCELLATIONS": sum(r.cancellations for r in done),
        "SINK_DROPS": sink_drops,
        "SATURATIONS": sum(f.saturations for f in frames) + sum(r.sub_saturations for r in done),
    }


def last_frame(timeline, choice=None):
    """LAST_FRAME and LAST_COUNTS after every frame has left SIC or was dropped."""
    if not timeline.frames:
        return 0, 0
    results = timeline.frame_results(choice)
    frame = timeline.frames[-1]
    if frame.bank is None:
        return (frame.number & FRAME_NUM_MASK) | frame.status << 16, 0
    result = results[frame.number]
    counts = [min(v, COUNT_MASK) for v in (result.candidates, result.decodes, result.errors,
                                            result.duplicates)]
    return ((result.number & FRAME_NUM_MASK) | result.status << 16 | result.passes << 24,
            counts[0] | counts[1] << 8 | counts[2] << 16 | counts[3] << 24)


IRQ_FRAME_DONE = 1 << 0
IRQ_COMMIT_REFUSED = 1 << 1
IRQ_BURST_DROPPED = 1 << 2
IRQ_FRAME_DROPPED = 1 << 3
IRQ_INPUT_OVERRUN = 1 << 4
IRQ_INTERNAL_OVERFLOW = 1 << 5
IRQ_SATURATION = 1 << 6


def irq_causes(counts_list, refused=False, overrun=False):
    """IRQ_STATUS from the counts of every carrier since the bits were last cleared."""
    status = 0
    for counts in counts_list:
        status |= IRQ_FRAME_DONE if counts["FRAMES"] else 0
        status |= IRQ_FRAME_DROPPED if counts["FRAMES_DROPPED"] else 0
        status |= IRQ_SATURATION if counts["SATURATIONS"] else 0
        status |= IRQ_BURST_DROPPED if counts["SINK_DROPS"] else 0
    status |= IRQ_COMMIT_REFUSED if refused else 0
    status |= IRQ_INPUT_OVERRUN if overrun else 0
    return status


def settled_before(timeline, stamp, window):
    """Whether every frame ended before `stamp` has surely left SIC by then, with no frame
    ending in the `window` samples before it, so that counters read at `stamp` are exact."""
    return all(not (stamp - window <= end < stamp) for end in timeline.ends.values())
