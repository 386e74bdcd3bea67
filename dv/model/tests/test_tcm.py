import numpy as np
import pytest

from rdm_model import tcm


def test_free_distance():
    assert tcm.free_distance_squared() == pytest.approx(4 + 2 * (2 - np.sqrt(2)), abs=1e-9)
    assert tcm.free_distance_squared() == pytest.approx(5.172, abs=5e-4)


def test_parity_checks_hold_on_coded_sequence():
    rng = np.random.default_rng(11)
    bits = rng.integers(0, 2, tcm.payload_bits_per_block(16, 16), dtype=np.uint8)
    m = tcm.encode_block(bits, 16, 16)
    z = [(m >> i) & 1 for i in range(3)]
    checks = (0o23, 0o04, 0o16)   # h0, h1, h2, bit k is the coefficient of D^k
    for t in range(4, m.size):
        total = 0
        for rail, h in enumerate(checks):
            for k in range(5):
                total ^= ((h >> k) & 1) & int(z[rail][t - k])
        assert total == 0, "parity check fails at step %d" % t


def test_predecessor_inverts_step():
    for state in range(16):
        for u in range(4):
            assert tcm.NEXT_STATE[tcm.predecessor(state, u), u] == state


@pytest.mark.parametrize("state", range(16))
def test_termination_from_every_state(state):
    for z1, z2 in tcm.termination_inputs(state):
        _, state = tcm.encoder_step(state, z1, z2)
    assert state == 0


def test_termination_formula():
    # both symbols are fixed by the state before the first
    s = (1, 0, 1, 1)
    index = s[0] | s[1] << 1 | s[2] << 2 | s[3] << 3
    assert tcm.termination_inputs(index) == [(s[1] ^ s[2], s[0] ^ s[1]), (s[1] ^ s[3], s[0])]


@pytest.mark.parametrize("rows,cols", [(16, 16), (16, 8), (1, 16), (16, 1), (3, 7), (5, 13)])
def test_interleaver_round_trip(rows, cols):
    coded = np.arange(rows * cols)
    sent = tcm.interleave(coded, rows, cols)
    for r in range(rows):
        for c in range(cols):
            assert sent[c * rows + r] == r * cols + c
    assert np.array_equal(tcm.deinterleave(sent, rows, cols), coded)

    # receiver rule: symbol i goes to row i mod R, column i div R
    block = np.empty((rows, cols), dtype=np.int64)
    for i, value in enumerate(sent):
        block[i % rows, i // rows] = value
    assert np.array_equal(block.reshape(-1), coded)


def test_block_starts_and_ends_in_state_zero():
    rng = np.random.default_rng(3)
    bits = rng.integers(0, 2, tcm.payload_bits_per_block(4, 4), dtype=np.uint8)
    m = tcm.encode_block(bits, 4, 4)
    state = 0
    for t in range(m.size):
        u = None
        for candidate in range(4):
            if tcm.OUTPUT[state, candidate] == m[t]:
                u = candidate
        assert u is not None
        state = tcm.NEXT_STATE[state, u]
    assert state == 0


@pytest.mark.parametrize("rows,cols", [(16, 16), (16, 8), (4, 4)])
def test_encode_decode_round_trip_high_snr(rows, cols):
    rng = np.random.default_rng(rows * 100 + cols)
    for _ in range(5):
        bits = rng.integers(0, 2, tcm.payload_bits_per_block(rows, cols), dtype=np.uint8)
        m = tcm.encode_block(bits, rows, cols)
        noise = 0.1 * (rng.standard_normal(m.size) + 1j * rng.standard_normal(m.size))
        decoded, points = tcm.viterbi_block(tcm.POINTS[m] + noise, rows, cols)
        assert np.array_equal(decoded, bits)
        assert np.array_equal(points, m)


def test_decoder_corrects_errors_and_erasures():
    rng = np.random.default_rng(7)
    bits = rng.integers(0, 2, tcm.payload_bits_per_block(16, 16), dtype=np.uint8)
    m = tcm.encode_block(bits, 16, 16)
    received = tcm.POINTS[m].copy()

    # isolated wrong symbols and erased symbols, far apart
    wrong = np.arange(10, 250, 40)
    received[wrong] = tcm.POINTS[(m[wrong] + 1) % 8]
    erased = np.zeros(m.size, dtype=bool)
    erased[np.arange(30, 250, 40)] = True
    received[erased] = -received[erased]
    assert np.count_nonzero(tcm.hard_points(received) != m) >= 6
    decoded, _ = tcm.viterbi_block(received, 16, 16, erased=erased)
    assert np.array_equal(decoded, bits)


def test_word_packing():
    bits = np.zeros(40, dtype=np.uint8)
    bits[0] = 1      # z1 of symbol 0
    bits[33] = 1     # z2 of symbol 16
    words = tcm.pack_words(bits)
    assert list(words) == [1, 2]
    rng = np.random.default_rng(1)
    bits = rng.integers(0, 2, 77, dtype=np.uint8)
    assert np.array_equal(tcm.unpack_words(tcm.pack_words(bits), 77), bits)
