import math

from .arith import check, rnd

F_DELAY = 4
TW_K = 5
VOTE_SHIFT = 3
START_POS = 32
COS = [int(math.floor(4096 * math.cos(2 * math.pi * t / 32) + 0.5)) for t in range(32)]
SIN = [int(math.floor(4096 * math.sin(2 * math.pi * t / 32) + 0.5)) for t in range(32)]


def farrow(a, b, c, d, mu):
    c1 = -2 * a - 3 * b + 6 * c - d
    c2 = 3 * a - 6 * b + 3 * c
    c3 = -a + 3 * b - 3 * c + d
    return rnd(3072 * b + mu * (64 * c1 + mu * (8 * c2 + mu * c3)), 11)


class Symbol:
    __slots__ = ("j", "stamp", "minus", "plus", "present", "level", "track", "pos")

    def __init__(self, j, stamp, minus, plus, present, level, track, pos):
        self.j = j
        self.stamp = stamp
        self.minus = minus
        self.plus = plus
        self.present = present
        self.level = level
        self.track = track
        self.pos = pos


class Timing:
    """Timing recovery of one channel from its restart.

    burst_state(k) gives the framer's burst state after symbol k, which is
    always known when symbol k + F_DELAY is due.
    """

    def __init__(self, fields, burst_state):
        self.acq_step = fields["ACQ_STEP"]
        self.n_track = fields["N_TRACK"]
        self.n_max = fields["N_MAX"]
        self.fade_step = fields["FADE_STEP"]
        self.burst_state = burst_state
        self.n = 0
        self.history = []
        self.w_re = 0
        self.w_im = 0
        self.power = 0
        self.prev_present = 0           # previous sample
        self.track = 0                  # mode of the last symbol
        self.pos = START_POS
        self.j = 0
        self.votes = 0
        self.n_size = self.n_track
        self.fade_count = 0
        self.prev_symbol_present = 0

    def step(self, i, q, present, level, stamp):
        """One 4-sps sample; returns the Symbol it completes, or None."""
        n = self.n
        self.n += 1
        self.history.append((i, q))
        if len(self.history) > 8:
            del self.history[0]

        # timing wave
        s = (i * i + q * q) >> 2
        r_re, r_im = ((s, 0), (0, -s), (-s, 0), (0, s))[n & 3]
        if present:
            if not self.track and not self.prev_present:
                self.w_re = self.w_im = self.power = 0
            self.w_re += (r_re - self.w_re) >> TW_K
            self.w_im += (r_im - self.w_im) >> TW_K
            self.power += (s - self.power) >> TW_K
        self.prev_present = present

        if n != (self.pos >> 3) + 3:
            return None

        # interpolation
        j = self.j
        self.j += 1
        track = int(j >= F_DELAY and bool(self.burst_state(j - F_DELAY)))
        self.track = track
        k = (self.pos >> 3) - 1
        mu = self.pos & 7

        def x(index):
            return self.history[index - n - 1]

        points = []
        for first in (k - 1, k + 1):
            a, b, c, d = x(first), x(first + 1), x(first + 2), x(first + 3)
            points.append((check(farrow(a[0], b[0], c[0], d[0], mu), 18, "x"),
                           check(farrow(a[1], b[1], c[1], d[1], mu), 18, "x")))
        symbol = Symbol(j, stamp, points[0], points[1], present, level, track, self.pos)

        # phase detector
        tau = self.pos & 31
        e = self.w_im * COS[tau] + self.w_re * SIN[tau]
        if e == 0 or abs(self.w_re) + abs(self.w_im) < (self.power >> VOTE_SHIFT):
            vote = 0
        else:
            vote = 1 if e < 0 else -1

        # random-walk loop
        if not track:
            delta = vote * self.acq_step
            self.votes = 0
            self.n_size = self.n_track
            self.fade_count = 0
        else:
            self.votes += vote
            delta = 0
            if self.votes >= self.n_size:
                delta, self.votes = 1, 0
            elif self.votes <= -self.n_size:
                delta, self.votes = -1, 0
            if present != self.prev_symbol_present:
                self.fade_count = 0
            if not present or self.n_size > self.n_track:
                self.fade_count += 1
                if self.fade_count >= self.fade_step:
                    self.fade_count = 0
                    if not present:
                        self.n_size = min(2 * self.n_size, self.n_max)
                    else:
                        self.n_size = max(self.n_size >> 1, self.n_track)
        self.prev_symbol_present = present
        self.pos += 32 + delta
        return symbol


def run(samples, marks, fields, burst_state):
    """Symbols of one channel from its 4-sps samples (I, Q) and their
    (present, level, stamp) marks; burst_state as for Timing."""
    timing = Timing(fields, burst_state)
    symbols = []
    for (i, q), (present, level, stamp) in zip(samples, marks):
        symbol = timing.step(int(i), int(q), present, level, stamp)
        if symbol is not None:
            symbols.append(symbol)
    return symbols
