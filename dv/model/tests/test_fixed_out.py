from rdm_model.fixed import out
from rdm_model.fixed.frm import NORMAL, TRUNCATED


def test_status_and_payload_words():
    symbols = [(n % 4, int(n == 3), int(n in (1, 2))) for n in range(17)]
    words = out.burst_words(5, NORMAL, symbols)
    assert len(words) == 3
    assert words[0] == (34 | (5 << 16), 5 | out.TUSER_START, 0)
    first = sum((n % 4) << (2 * n) for n in range(16))
    assert words[1] == (first, 5 | out.TUSER_FADE | (2 << 10), 0)
    assert words[2] == (0, 5 | out.TUSER_END, 1)


def test_quality_saturates_and_truncation_marks_every_word():
    symbols = [(3, 0, 1)] * 16
    words = out.burst_words(47, TRUNCATED, symbols)
    assert words[0][0] == 32 | (47 << 16) | (3 << 22)
    assert all(user & out.TUSER_TRUNCATED for _, user, _ in words)
    assert words[1] == (0xFFFFFFFF, 47 | out.TUSER_TRUNCATED | out.TUSER_END | (7 << 10), 1)


def test_empty_burst_is_the_status_word_alone():
    status = (2 << 16) | (1 << 22)
    assert out.burst_words(2, 1, []) == [(status, 2 | out.TUSER_START | out.TUSER_END, 1)]


def test_packer_follows_open_and_close_across_blocks():
    items = [("OPEN",)] + [("PAY", 1, 0, 0)] * 20 + [("CLOSE", NORMAL), ("APPLY",),
                                                     ("OPEN",), ("CLOSE", TRUNCATED)]
    bursts = out.pack(0, items)
    assert len(bursts) == 2
    assert bursts[0][0][0] == 40 and bursts[0][1][0] == 0x55555555 and bursts[0][2][0] == 0x55
    assert bursts[1] == [(3 << 22, out.TUSER_START | out.TUSER_END | out.TUSER_TRUNCATED, 1)]
