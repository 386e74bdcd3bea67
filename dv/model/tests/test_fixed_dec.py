import numpy as np
import pytest

from rdm_model.fixed import dec
from rdm_model import tcm

POINTS = np.exp(1j * np.pi * np.arange(8) / 4)


def soft(coded, amplitude=24.0, sigma=0.0, rng=None):
    d = amplitude * POINTS[coded]
    if sigma:
        d = d + sigma * (rng.standard_normal(d.size) + 1j * rng.standard_normal(d.size))
    rails = np.clip(np.round(np.stack([d.real, d.imag], axis=1)), -63, 63).astype(int)
    return [(int(i), int(q), 0) for i, q in rails]


def test_branch_metrics_by_hand():
    assert dec.branch_metrics(24, 0) == [96, 68, 0, -68, -96, -68, 0, 68]
    # R(-M, 6) is not -R(M, 6)
    assert dec.branch_metrics(1, 0)[0] == 4 and dec.branch_metrics(1, 0)[4] == -4
    assert dec.branch_metrics(0, 1)[1] == 3 and dec.branch_metrics(0, 1)[5] == -3
    assert max(dec.branch_metrics(63, 63)) == dec.branch_metrics(63, 63)[1] == 356


def test_predecessor_table_inverts_the_encoder():
    for state in range(16):
        for u in range(4):
            m, nxt = tcm.encoder_step(state, u & 1, u >> 1)
            assert dec.PRED[nxt, u] == state
            assert dec.POINT[nxt, u] == m


@pytest.mark.parametrize("rows, cols", [(1, 16), (16, 1), (4, 4), (16, 16), (3, 7)])
def test_clean_block_decodes_exactly(rows, cols):
    rng = np.random.default_rng(rows * 31 + cols)
    bits = rng.integers(0, 2, 2 * (rows * cols - 2))
    coded = tcm.encode_block(bits, rows, cols)
    u, fade, mismatch = dec.decode_block(soft(coded), rows, cols)
    assert np.array_equal(u & 1, bits[0::2]) and np.array_equal(u >> 1, bits[1::2])
    assert not fade.any() and not mismatch.any()


def test_noisy_block_corrects_hard_errors():
    rng = np.random.default_rng(8)
    bits = rng.integers(0, 2, 2 * 254)
    coded = tcm.encode_block(bits, 16, 16)
    cells = soft(coded, sigma=6.0, rng=rng)
    u, _, mismatch = dec.decode_block(cells, 16, 16)
    assert np.array_equal(u & 1, bits[0::2]) and np.array_equal(u >> 1, bits[1::2])
    hard = [dec.hard_decision(dec.branch_metrics(i, q)) for i, q, _ in cells]
    assert np.array_equal(mismatch, (np.array(hard) != coded)[:254])
    assert mismatch.sum() > 0


def test_ties_take_the_smallest_input():
    # with every metric zero all candidates tie, so u = 0 throughout
    cells = [(0, 0, 0)] * 16
    u, fade, mismatch = dec.decode_block(cells, 4, 4)
    assert not u.any() and not mismatch.any()


def test_erasures_zero_the_metrics_but_keep_the_hard_decision():
    cells = [(0, 20, 1)] * 16
    u, fade, mismatch = dec.decode_block(cells, 4, 4)
    assert not u.any() and fade.all()
    # decoded points are 0 and the hard decision is 2
    assert mismatch.all()


def test_erased_symbols_are_bridged():
    rng = np.random.default_rng(12)
    bits = rng.integers(0, 2, 2 * 62)
    coded = tcm.encode_block(bits, 8, 8)
    cells = soft(coded)
    cells = [(i, q, 1) if t % 5 == 2 else (i, q, 0) for t, (i, q, _) in enumerate(cells)]
    u, fade, _ = dec.decode_block(cells, 8, 8)
    assert np.array_equal(u & 1, bits[0::2]) and np.array_equal(u >> 1, bits[1::2])
    assert list(fade[:6]) == [0, 0, 1, 0, 0, 0]


def test_job_stream_passes_markers_in_order():
    rng = np.random.default_rng(1)
    coded = tcm.encode_block(rng.integers(0, 2, 28), 4, 4)
    items = dec.run([("OPEN", 0), ("BLOCK", 0, 4, 4, soft(coded), 0), ("CLOSE", 3, 0),
                     ("APPLY", 1, 0)])
    assert items[0] == ("OPEN",) and items[-2:] == [("CLOSE", 3), ("APPLY",)]
    assert len(items) == 2 + 14 + 1
