from rdm_model.fixed import frm
from rdm_model.fixed.ddet import Soft

SYNC = (0, 1, 2, 3, 3, 2, 1, 0, 0, 2, 1, 3)
POST = (1, 1, 0, 0, 3, 3, 2, 2)
FIELDS = {"ROWS": 2, "COLS": 8, "MAX_BLOCKS": 2, "SYNC": SYNC + (0,) * 20, "SYNC_LEN": 12,
          "SYNC_THR": 12, "POST": POST + (0,) * 24, "POST_LEN": 8, "POST_THR": 12,
          "POST_WIN": 2, "FADE_LIMIT": 5}
POINT = ((24, 0), (0, 24), (-24, 0), (0, -24))


class Feed:
    def __init__(self, fields=FIELDS):
        self.framer = frm.Framer(fields)
        self.stamp = 1000
        self.jobs = []

    def send(self, values, present=1):
        for i, q in values:
            soft = Soft(0, self.stamp, i, q, present, (i, q), 0)
            self.stamp += 64
            self.jobs.append((self.stamp - 64, self.framer.step(soft)))
        return self

    def kinds(self):
        return [(stamp, job[0]) for stamp, jobs in self.jobs for job in jobs]


def pattern(values):
    return [POINT[w] for w in values]


def payload(count, first=0):
    return [((first + n) % 50 - 25, 7) for n in range(count)]


def test_correlation_values():
    window = [(3, -4), (-5, 2), (1, 1)]
    assert frm.correlate(window, (0, 1, 2)) == (3 + 2 - 1, 7 + 7 + 2)
    assert frm.correlate(window, (3, 2, 3)) == (4 + 5 - 1, 16)
    assert frm.detected(window, (0, 1, 2), 16) is False
    assert frm.detected([(10, 0)], (0,), 16) is True
    assert frm.detected([(0, 0)], (0,), 0) is False


def test_sync_opens_and_blocks_fill_by_columns():
    feed = Feed().send(payload(5)).send(pattern(SYNC))
    assert feed.kinds() == [(1000 + 16 * 64, "OPEN")]
    assert feed.framer.burst_states[-1] == 1 and feed.framer.burst_states[-2] == 0
    feed.send(payload(16, first=100))
    block = feed.jobs[-1][1][0]
    assert block[:4] == ("BLOCK", 0, 2, 8)
    cells = block[4]
    # symbol i goes to row i mod R, column i div R
    received = payload(16, first=100)
    for i, (a, b) in enumerate(received):
        assert cells[(i % 2) * 8 + i // 2] == (a, b, 0)


def test_postamble_closes_inside_the_window():
    # two extra symbols put the postamble's end at i = L_post - 1 + W
    feed = Feed().send(pattern(SYNC)).send(payload(16)).send(payload(2)).send(pattern(POST))
    kinds = [kind for _, kind in feed.kinds()]
    assert kinds == ["OPEN", "BLOCK", "CLOSE"]
    close = feed.jobs[-1][1][0]
    assert close[:2] == ("CLOSE", frm.NORMAL)
    assert feed.framer.burst_states[-1] == 0


def test_postamble_outside_the_window_is_ignored():
    feed = Feed().send(pattern(SYNC)).send(payload(16)).send(payload(2)).send(pattern(POST))
    late = Feed().send(pattern(SYNC)).send(payload(16)).send(payload(3)).send(pattern(POST))
    assert [k for _, k in feed.kinds()][-1] == "CLOSE"
    assert [k for _, k in late.kinds()] == ["OPEN", "BLOCK"]


def test_no_postamble_after_max_blocks():
    feed = Feed().send(pattern(SYNC)).send(payload(32)).send(payload(10))
    closes = [(stamp, job) for stamp, jobs in feed.jobs for job in jobs if job[0] == "CLOSE"]
    assert len(closes) == 1 and closes[0][1][1] == frm.NO_POSTAMBLE
    # i = L_post - 1 + W = 9 of the third block
    assert closes[0][0] == 1000 + (12 + 32 + 9) * 64


def test_fade_run_loses_the_burst():
    feed = Feed().send(pattern(SYNC)).send(payload(3)).send(payload(5), present=0)
    assert [k for _, k in feed.kinds()] == ["OPEN"]
    assert feed.framer.fade_onsets == [1000 + 15 * 64]
    feed.send(payload(1), present=0)
    assert feed.jobs[-1][1][0][:2] == ("CLOSE", frm.LOST)


def test_fade_tag_is_written():
    feed = Feed().send(pattern(SYNC)).send(payload(4)).send(payload(2), present=0)
    feed.send(payload(10))
    cells = feed.jobs[-1][1][0][4]
    assert cells[(4 % 2) * 8 + 4 // 2][2] == 1 and cells[(5 % 2) * 8 + 5 // 2][2] == 1
    assert sum(c[2] for c in cells) == 2


def test_park_waits_for_commit_stamp_and_low_present():
    feed = Feed()
    feed.framer.set_commit(1000 + 3 * 64)
    feed.send(payload(2), present=0)
    assert feed.framer.park_stamp is None
    feed.send(payload(4), present=1)
    assert feed.framer.armed and feed.framer.park_stamp is None
    feed.send(payload(1), present=0)
    assert feed.framer.park_stamp == 1000 + 6 * 64
    # a parked channel detects nothing
    feed.send(pattern(SYNC))
    assert feed.kinds() == []


def test_armed_channel_still_opens_and_parks_after_the_burst():
    feed = Feed()
    feed.framer.set_commit(1000)
    feed.send(pattern(SYNC)).send(payload(16)).send(pattern(POST))
    assert [k for _, k in feed.kinds()] == ["OPEN", "BLOCK", "CLOSE"]
    feed.send(payload(2), present=1).send(payload(1), present=0)
    assert feed.framer.park_stamp == 1000 + (12 + 16 + 8 + 2) * 64


def test_apply_truncates_an_open_burst():
    feed = Feed().send(pattern(SYNC)).send(payload(5))
    assert feed.framer.apply(5000) == [("CLOSE", frm.TRUNCATED, 5000)]
    assert frm.Framer(FIELDS).apply(5000) == []


def test_flush_after_a_block_restarts_in_the_other_half():
    feed = Feed().send(pattern(SYNC)).send(payload(16))
    assert feed.jobs[-1][1][0][:2] == ("BLOCK", 0)
    assert feed.framer.apply(5000) == [("CLOSE", frm.TRUNCATED, 5000)]
    restarted = Feed()
    restarted.framer = frm.Framer(FIELDS, feed.framer.half)
    restarted.send(pattern(SYNC)).send(payload(32)).send(pattern(POST))
    blocks = [job[1] for _, jobs in restarted.jobs for job in jobs if job[0] == "BLOCK"]
    assert blocks == [1, 0]


def test_no_detection_before_sync_length():
    # the tail of the sync word alone would match the zero history of a restart
    feed = Feed().send(pattern(SYNC[-6:]))
    assert [k for _, k in feed.kinds()] == []
    feed = Feed().send(pattern(SYNC))
    assert [k for _, k in feed.kinds()] == ["OPEN"]
