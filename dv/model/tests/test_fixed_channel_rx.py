import numpy as np
import pytest

from fixed_stimulus import BANKS, bursts, channel_set, payload_bits
from rdm_model.fixed import channel_rx, shadow
from rdm_model.fixed.frm import NORMAL, TRUNCATED


@pytest.mark.parametrize("rate", [2400, 4800, 9600])
def test_clean_burst_decodes_exactly(rate):
    rng = np.random.default_rng(rate)
    cs = channel_set(rng, rate, -25000.0, rows=4 if rate == 2400 else 8)
    iq, made = bursts(rng, cs, [2000], blocks=2 if rate == 2400 else 3, offset_hz=rate / 16)
    result = channel_rx.run(iq, [(0, "COMMIT", shadow.from_channel_set(cs))], BANKS, channel=9)
    assert result.restarts == [1] and result.causes == [NORMAL]
    words = result.bursts[0]
    assert np.array_equal(payload_bits(words), made[0].bits)
    assert words[0][1] == 9 | 64 and words[-1][2] == 1
    assert all((user >> 10) == 0 for _, user, _ in words)


def test_commit_parks_after_the_burst_and_keeps_the_phase():
    rng = np.random.default_rng(21)
    cs = channel_set(rng, 9600, 30000.0)
    new = channel_set(rng, 9600, 31500.0, rows=4, cols=16, max_blocks=2)
    iq, made = bursts(rng, cs, [1000, 20000], sets=[cs, new])
    commit = 1000 + 60 * 64
    result = channel_rx.run(iq, [(0, "COMMIT", shadow.from_channel_set(cs)),
                                 (commit, "COMMIT", shadow.from_channel_set(new)),
                                 (commit + 100, "COMMIT", shadow.from_channel_set(new))],
                            BANKS)
    assert result.causes == [NORMAL, NORMAL]
    assert len(result.parks) == 1 and result.parks[0] > result.close_stamps[0]
    assert result.restarts == [1, result.parks[0] + channel_rx.D_APPLY + 1]
    assert result.refused == [(commit + 100, "COMMIT", "apply state")]
    assert np.array_equal(payload_bits(result.bursts[0]), made[0].bits)
    assert np.array_equal(payload_bits(result.bursts[1]), made[1].bits)


def test_flush_truncates_and_keeps_finished_blocks():
    rng = np.random.default_rng(22)
    cs = channel_set(rng, 9600, 0.0)
    iq, made = bursts(rng, cs, [1000], blocks=4)
    flush = 1000 + (32 + 16 + 2 * 64 + 10) * 64 + 600
    result = channel_rx.run(iq, [(0, "COMMIT", shadow.from_channel_set(cs)),
                                 (flush, "FLUSH", shadow.from_channel_set(cs))], BANKS)
    assert result.causes[0] == TRUNCATED
    assert result.restarts == [1, flush + 1] and result.parks == []
    words = result.bursts[0]
    assert all(user & 256 for _, user, _ in words)
    assert np.array_equal(payload_bits(words), made[0].bits[:2 * 2 * 62])


def test_half_survives_flush_and_disable(monkeypatch):
    halves = []

    class Recording(channel_rx.Framer):
        def __init__(self, fields, half=0):
            halves.append(half)
            super().__init__(fields, half)

    monkeypatch.setattr(channel_rx, "Framer", Recording)
    rng = np.random.default_rng(22)
    cs = channel_set(rng, 9600, 0.0)
    iq, made = bursts(rng, cs, [1000], blocks=4)
    flush = 1000 + (32 + 16 + 64 + 10) * 64 + 600
    off = dict(shadow.from_channel_set(cs), ENABLE=0)
    result = channel_rx.run(iq, [(0, "COMMIT", shadow.from_channel_set(cs)),
                                 (flush, "FLUSH", shadow.from_channel_set(cs)),
                                 (flush + 5000, "FLUSH", off),
                                 (flush + 10000, "COMMIT", shadow.from_channel_set(cs))], BANKS)
    assert result.restarts == [1, flush + 1, flush + 5001, flush + 10001]
    assert result.causes[0] == TRUNCATED
    assert np.array_equal(payload_bits(result.bursts[0]), made[0].bits[:2 * 62])
    # one block was finished before the flush, so every restart fills half 1 first
    assert halves == [0, 1, 1]


def test_disabled_channel_injects_at_the_command():
    rng = np.random.default_rng(23)
    cs = channel_set(rng, 4800, 10000.0)
    iq, _ = bursts(rng, cs, [6000], blocks=1)
    result = channel_rx.run(iq, [(3000, "COMMIT", shadow.from_channel_set(cs))], BANKS)
    assert result.restarts == [3001] and result.causes == [NORMAL]
    off = dict(shadow.from_channel_set(cs), ENABLE=0)
    result = channel_rx.run(iq, [(10, "FLUSH", off), (3000, "COMMIT", off)], BANKS)
    assert result.restarts == [11, 3001] and result.bursts == []


def test_commands_in_a_latency_window_are_refused_by_the_model():
    rng = np.random.default_rng(24)
    cs = channel_set(rng, 9600, 0.0)
    iq, _ = bursts(rng, cs, [1000], blocks=1)
    fields = shadow.from_channel_set(cs)
    with pytest.raises(channel_rx.TimingDependent):
        channel_rx.run(iq, [(0, "COMMIT", fields), (500, "FLUSH", fields)], BANKS)
    bad = dict(fields, ROWS=2, COLS=8, POST_LEN=16, POST_WIN=2)
    result = channel_rx.run(iq, [(0, "COMMIT", bad)], BANKS)
    assert result.restarts == [] and result.refused[0][2].startswith("shape")


def test_flush_in_wait_idle_replaces_the_commit():
    rng = np.random.default_rng(25)
    cs = channel_set(rng, 9600, 0.0)
    iq, _ = bursts(rng, cs, [1000], blocks=2)
    fields = shadow.from_channel_set(cs)
    during = 1000 + 60 * 64
    result = channel_rx.run(iq, [(0, "COMMIT", fields), (during, "COMMIT", fields),
                                 (during + 300, "FLUSH", fields)], BANKS)
    assert result.parks == [] and result.restarts == [1, during + 301]
    assert result.causes[0] == TRUNCATED


def test_half_band_offsets_are_tracked():
    rng = np.random.default_rng(26)
    cs = channel_set(rng, 9600, 0.0)
    iq, made = bursts(rng, cs, [1000], blocks=2, offset_hz=9600 / 8)
    result = channel_rx.run(iq, [(0, "COMMIT", shadow.from_channel_set(cs))], BANKS)
    assert result.causes == [NORMAL]
    assert np.array_equal(payload_bits(result.bursts[0]), made[0].bits)
