from collections import deque
from dataclasses import dataclass, field

import numpy as np

from . import dec, shadow
from .chan import PHASE_MASK, Channelizer
from .ddet import Detector
from .frm import LOST, NO_POSTAMBLE, PAYLOAD, Framer
from .out import Packer
from .pwr import Radiometer
from .tim import Timing

D_APPLY = 128
REPORT_MARGIN = 32     # a park report reaches control within 32 samples of its symbol
RETIRE_MARGIN = 1024   # R_APPLY: a marker retires within 1,024 samples of its injection
CHUNK = 1 << 15

IDLE, WAIT_IDLE, WAIT_INJECT, IN_FLIGHT = range(4)


class TimingDependent(ValueError):
    """The command meets the handshake in a window whose outcome depends on latency."""


@dataclass
class Result:
    bursts: list = field(default_factory=list)        # each a list of (tdata, tuser, tlast)
    causes: list = field(default_factory=list)
    open_stamps: list = field(default_factory=list)
    close_stamps: list = field(default_factory=list)
    restarts: list = field(default_factory=list)      # restart stamps, n_i + 1
    injections: list = field(default_factory=list)    # (n_i, fields, flush)
    parks: list = field(default_factory=list)         # n_p of every park report
    accepted: list = field(default_factory=list)      # n_c of every accepted command
    refused: list = field(default_factory=list)       # (n_c, kind, reason)
    onset_stamps: list = field(default_factory=list)
    open_at_end: bool = False
    symbols: list = field(default_factory=list)       # (Symbol, Soft) when traced

    @property
    def fade_onsets(self):
        return len(self.onset_stamps)

    @property
    def false_alarms(self):
        return sum(1 for cause in self.causes if cause in (NO_POSTAMBLE, LOST))


class Segment:
    """The chain of one channel under one enabled set, from its restart."""

    def __init__(self, samples, fields, phase, restart, banks, sink, trace, half):
        self.samples = samples
        self.fields = fields
        self.phase = phase
        self.restart = restart
        self.chan = Channelizer(fields["FREQ"], phase, banks[fields["BANK"]],
                                shadow.FIR_DECIM[fields["RATE"]], restart)
        self.radiometer = Radiometer(fields["DET_THR"], fields["FADE_THR"])
        self.framer = Framer(fields, half)
        self.timing = Timing(fields, self.framer.burst_states.__getitem__)
        self.detector = Detector()
        self.sink = sink
        self.trace = trace
        self.queue = deque()
        self.fed = restart
        self.reported = False

    def phase_at(self, stamp):
        return (self.phase + (stamp - self.restart) * (int(self.fields["FREQ"]) & PHASE_MASK)) \
            & PHASE_MASK

    def advance(self, limit, stop_at_park=False):
        """Process every item stamped at most `limit`; with stop_at_park, return
        the stamp of a park as soon as the framer reports one."""
        total = self.samples.shape[0]
        while True:
            if not self.queue:
                if self.fed > limit or self.fed >= total:
                    return None
                end = min(self.fed + CHUNK, total)
                _, _, fir = self.chan.process(self.samples[self.fed:end])
                self.fed = end
                self.queue.extend((int(s), int(i), int(q)) for s, i, q in fir)
                continue
            if self.queue[0][0] > limit:
                return None
            stamp, i, q = self.queue.popleft()
            present, level = self.radiometer.step(i, q)
            symbol = self.timing.step(i, q, present, level, stamp)
            if symbol is None:
                continue
            soft = self.detector.step(symbol)
            if self.trace is not None:
                self.trace.append((symbol, soft))
            self.sink(self.framer.step(soft))
            if stop_at_park and self.framer.park_stamp is not None and not self.reported:
                self.reported = True
                return self.framer.park_stamp


def _fields(value):
    if isinstance(value, dict):
        merged = dict(shadow.from_words([0] * 12))
        merged.update(value)
        return merged
    return shadow.from_words(value)


def run(samples, commands, banks, channel=0, trace=False, retire_margin=RETIRE_MARGIN):
    """One channel end to end, with a live sink.

    samples: (N, 2) accepted input samples (I, Q), line n has stamp n.
    commands: (n_c, "COMMIT" or "FLUSH", shadow set) in stamp order; a set is a
    dict of interface fields or the 12 shadow words. banks: bank to its taps (at most 256).
    Rate budget and page pool checks are left to the caller.
    """
    samples = np.asarray(samples, dtype=np.int64).reshape(-1, 2)
    total = samples.shape[0]
    result = Result()
    packer = Packer(channel)
    open_stamp = [None]
    handshake = {"state": IDLE, "segment": None, "active": dict(shadow.DISABLED),
           "inject": None, "pending": None, "half": 0}

    def sink(jobs):
        for job in jobs:
            kind = job[0]
            if kind == "OPEN":
                open_stamp[0] = job[1]
            elif kind == "CLOSE":
                result.open_stamps.append(open_stamp[0])
                result.close_stamps.append(job[2])
            for item in dec.run([job]):
                packer.item(item)

    def inject(n_i, fields, flush):
        segment = handshake["segment"]
        jobs = []
        phase = 0
        if segment is not None:
            segment.advance(n_i)
            jobs = segment.framer.apply(n_i)
            result.onset_stamps += segment.framer.fade_onsets
            handshake["half"] = segment.framer.half
            phase = segment.phase_at(n_i + 1)
        sink(jobs + [("APPLY", int(flush), n_i)])
        handshake["segment"] = None
        if fields["ENABLE"]:
            handshake["segment"] = Segment(samples, fields, phase, n_i + 1, banks, sink,
                                     result.symbols if trace else None, handshake["half"])
        handshake["active"] = fields
        handshake["state"] = IN_FLIGHT
        handshake["inject"] = n_i
        result.restarts.append(n_i + 1)
        result.injections.append((n_i, fields, int(flush)))

    def resolve(t, final=False):
        """Bring the handshake to the state a command completing before sample t sees."""
        while True:
            state = handshake["state"]
            if state == WAIT_IDLE:
                n_p = handshake["segment"].advance(min(t, total) - 1, stop_at_park=True)
                if n_p is None:
                    return
                result.parks.append(n_p)
                if not final and t < n_p + REPORT_MARGIN:
                    raise TimingDependent("command at %d meets the park report of %d" % (t, n_p))
                handshake["state"] = WAIT_INJECT
                handshake["inject"] = n_p + D_APPLY
            elif state == WAIT_INJECT:
                if handshake["inject"] >= min(t, total):
                    return
                fields, flush = handshake["pending"]
                inject(handshake["inject"], fields, flush)
            elif state == IN_FLIGHT:
                if t < handshake["inject"] + retire_margin and not final:
                    raise TimingDependent("command at %d meets the marker of %d in flight"
                                          % (t, handshake["inject"]))
                handshake["state"] = IDLE
            else:
                return

    for n_c, kind, value in commands:
        n_c = int(n_c)
        fields = _fields(value)
        if n_c >= total:
            break
        resolve(n_c)
        state = handshake["state"]
        if kind == "FLUSH":
            waiting = state == WAIT_IDLE
            fields = shadow.flush_set(waiting, handshake["pending"][0] if waiting else None, fields)
        reason = shadow.refusal(fields)
        if kind not in ("COMMIT", "FLUSH"):
            raise ValueError("unknown command %r" % (kind,))
        if state in (WAIT_INJECT, IN_FLIGHT) or (state == WAIT_IDLE and kind == "COMMIT"):
            reason = "apply state"
        if reason is not None:
            result.refused.append((n_c, kind, reason))
            continue
        result.accepted.append(n_c)
        if kind == "FLUSH" or not handshake["active"]["ENABLE"]:
            if state == WAIT_IDLE:
                handshake["segment"].framer.clear_commit()
            handshake["state"] = WAIT_INJECT
            handshake["inject"] = n_c
            handshake["pending"] = (fields, kind == "FLUSH")
        else:
            handshake["state"] = WAIT_IDLE
            handshake["pending"] = (fields, False)
            handshake["segment"].framer.set_commit(n_c)

    # run out the input
    resolve(total, final=True)
    if handshake["segment"] is not None:
        handshake["segment"].advance(total - 1)
        result.onset_stamps += handshake["segment"].framer.fade_onsets
        result.open_at_end = handshake["segment"].framer.state == PAYLOAD
    result.bursts = packer.bursts
    result.causes = packer.causes
    return result
