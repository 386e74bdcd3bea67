HISTORY = 32
SEARCH, PAYLOAD = 0, 1
NORMAL, NO_POSTAMBLE, LOST, TRUNCATED = range(4)
CAUSE_NAMES = ("NORMAL", "NO_POSTAMBLE", "LOST", "TRUNCATED")


def correlate(window, pattern):
    """(C, A) of a pattern over the soft symbols (I, Q) that end the window."""
    c = 0
    a = 0
    for (i, q), w in zip(window, pattern):
        c += (i, q, -i, -q)[w]
        a += abs(i) + abs(q)
    return c, a


def detected(window, pattern, threshold):
    c, a = correlate(window, pattern)
    return c > 0 and 16 * c >= threshold * a and a >= 8 * len(pattern)


class Framer:
    """Burst framer of one channel from its restart.

    step() returns the jobs a symbol sends to the decoder:
    ("OPEN", stamp), ("BLOCK", half, R, C, cells, stamp) with cells (I, Q, fade)
    in row order, and ("CLOSE", cause, stamp). `half` is the deinterleaver half
    that the channel fills next, which only a reset returns to 0.
    """

    def __init__(self, fields, half=0):
        self.rows = fields["ROWS"]
        self.cols = fields["COLS"]
        self.max_blocks = fields["MAX_BLOCKS"]
        self.sync = tuple(fields["SYNC"][:fields["SYNC_LEN"]])
        self.sync_thr = fields["SYNC_THR"]
        self.post = tuple(fields["POST"][:fields["POST_LEN"]])
        self.post_thr = fields["POST_THR"]
        self.post_win = fields["POST_WIN"]
        self.fade_limit = fields["FADE_LIMIT"]
        self.history = [(0, 0)] * HISTORY
        self.state = SEARCH
        self.half = half
        self.index = 0
        self.blocks = 0
        self.fade_run = 0
        self.cells = [None] * (self.rows * self.cols)
        self.prev_present = 0
        self.commit_stamp = None
        self.armed = False
        self.parked = False
        self.park_stamp = None
        self.burst_states = []
        self.searched = 0                  # symbols since the restart or the last close
        self.fade_onsets = []              # stamps of falls of present inside a burst

    def set_commit(self, stamp):
        """A commit waits for this channel from its stamp n_c on."""
        self.commit_stamp = stamp

    def clear_commit(self):
        self.commit_stamp = None

    def step(self, soft):
        jobs = []
        present = soft.present
        self.history = self.history[1:] + [(soft.i, soft.q)]

        # park arming
        if self.commit_stamp is not None and not self.armed and soft.stamp >= self.commit_stamp:
            self.armed = True

        if self.state == SEARCH:
            self.searched += 1
            if self.parked:
                pass
            elif self.armed and not present:
                self.parked = True
                self.park_stamp = soft.stamp
            elif (present and self.searched >= len(self.sync)
                  and detected(self.history[HISTORY - len(self.sync):], self.sync,
                               self.sync_thr)):
                jobs.append(("OPEN", soft.stamp))
                self.state = PAYLOAD
                self.blocks = 0
                self.index = 0
                self.fade_run = 0
        else:
            self._payload(soft, jobs)

        self.burst_states.append(int(self.state == PAYLOAD))
        self.prev_present = present
        return jobs

    def _payload(self, soft, jobs):
        present = soft.present
        i = self.index
        length = self.rows * self.cols
        post_len = len(self.post)

        # fade run
        if present:
            self.fade_run = 0
        else:
            if self.prev_present:
                self.fade_onsets.append(soft.stamp)
            self.fade_run += 1
        if self.fade_run > self.fade_limit:
            self._close(LOST, soft.stamp, jobs)
            return

        # postamble window
        last = post_len - 1 + self.post_win
        if self.blocks >= 1 and post_len - 1 <= i <= last:
            if detected(self.history[HISTORY - post_len:], self.post, self.post_thr):
                self._close(NORMAL, soft.stamp, jobs)
                return
        if self.blocks == self.max_blocks and i == last:
            self._close(NO_POSTAMBLE, soft.stamp, jobs)
            return

        # deinterleaver write
        row = i % self.rows
        col = i // self.rows
        self.cells[row * self.cols + col] = (soft.i, soft.q, int(not present))
        if i == length - 1:
            jobs.append(("BLOCK", self.half, self.rows, self.cols, list(self.cells), soft.stamp))
            self.half ^= 1
            self.blocks += 1
            self.index = 0
        else:
            self.index = i + 1

    def _close(self, cause, stamp, jobs):
        jobs.append(("CLOSE", cause, stamp))
        self.state = SEARCH
        self.searched = 0

    def apply(self, stamp):
        """The APPLY marker reaches the framer; returns the jobs it sends before it."""
        jobs = []
        if self.state == PAYLOAD:
            self._close(TRUNCATED, stamp, jobs)
        return jobs


def run(softs, fields, commit_stamp=None):
    """Jobs and burst states of one channel under one set."""
    framer = Framer(fields)
    if commit_stamp is not None:
        framer.set_commit(commit_stamp)
    jobs = []
    for soft in softs:
        jobs.extend(framer.step(soft))
    return jobs, framer
