import numpy as np

from rdm_model.fixed import chan


def impulse(tap, value=1 << 17):
    taps = np.zeros(chan.BANK_TAPS, dtype=np.int64)
    taps[tap] = value
    return taps


def constant_run(i, q, count, taps, decim=2):
    channelizer = chan.Channelizer(0, 0, taps, decim, restart=100)
    return channelizer.process(np.tile([i, q], (count, 1)))


def test_cic_dc_gain_and_shift():
    mix, cic, _ = constant_run(8000, -3000, 400, impulse(0))
    m = mix[0, 1:]
    assert np.all(mix[:, 1:] == m)
    # gain 4096 then a shift of 14, once the four stages have filled
    expected = (4096 * m + (1 << 13)) >> 14
    assert np.all(cic[4:, 1:] == expected)
    assert not np.all(cic[0, 1:] == expected)


def test_stamps_and_decimation_phase():
    mix, cic, fir = constant_run(100, 100, 64, impulse(0), decim=4)
    assert list(mix[:3, 0]) == [100, 101, 102]
    assert list(cic[:3, 0]) == [107, 115, 123]
    assert list(fir[:, 0]) == [131, 163]


def test_fir_delay_and_saturation():
    _, cic, fir = constant_run(20000, 5000, 800, impulse(5), decim=2)
    # output after CIC output j is x_(j-5)
    outs = cic[1::2]
    delayed = np.concatenate([np.zeros((5, 2), dtype=np.int64), cic[:, 1:]])[:cic.shape[0]]
    assert np.all(fir[:, 1:] == delayed[1::2])
    assert outs.shape[0] == fir.shape[0]

    big = np.full(chan.BANK_TAPS, (1 << 17) - 1, dtype=np.int64)
    _, _, fir = constant_run(20000, -20000, 800, big, decim=2)
    assert fir[-1, 1] == 32767 and fir[-1, 2] == -32768


def test_cic_extremes_fit():
    rng = np.random.default_rng(9)
    corners = np.array([[-32768, -32768], [32767, 32767], [-32768, 32767], [32767, -32768]])
    iq = corners[rng.integers(0, 4, 4096)]
    channelizer = chan.Channelizer(0x12345678, 0, impulse(0), 8, 0)
    _, cic, _ = channelizer.process(iq)
    assert np.abs(cic[:, 1:]).max() < 1 << 15


def test_chunks_match_one_pass():
    rng = np.random.default_rng(5)
    iq = rng.integers(-20000, 20000, (3000, 2))
    taps = rng.integers(-4000, 4000, chan.BANK_TAPS)
    whole = chan.Channelizer(0x0ABCDEF1, 77, taps, 8, 0).process(iq)
    split = chan.Channelizer(0x0ABCDEF1, 77, taps, 8, 0)
    parts = [split.process(iq[a:b]) for a, b in ((0, 1), (1, 700), (700, 701), (701, 3000))]
    for n in range(3):
        assert np.array_equal(whole[n], np.concatenate([p[n] for p in parts]))


def test_apply_keeps_phase_and_enable_starts_at_zero():
    rng = np.random.default_rng(6)
    iq = rng.integers(-20000, 20000, (1000, 2))
    banks = {0: impulse(0)}
    first = {"ENABLE": 1, "RATE": 2, "BANK": 0, "FREQ": 0x01000000}
    second = {"ENABLE": 1, "RATE": 2, "BANK": 0, "FREQ": 0x02000000}
    off = {"ENABLE": 0, "RATE": 2, "BANK": 0, "FREQ": 0}
    items, mix, _ = chan.run_channel(iq, [(10, first, 0), (300, second, 0), (600, off, 1),
                                          (700, first, 0)], banks)

    # phase of sample s under each set
    def phase(s):
        if s <= 300:
            return (s - 11) * 0x01000000
        if s <= 600:
            return (290 * 0x01000000 + (s - 301) * 0x02000000) & 0xFFFFFFFF
        return (s - 701) * 0x01000000

    stamps = mix[:, 0]
    assert stamps[0] == 11 and 601 not in stamps and stamps[-1] == 999
    expected = chan.mixer(iq[stamps], [phase(int(s)) for s in stamps])
    assert np.array_equal(mix[:, 1:], expected)

    applies = [item for item in items if item[0] == "APPLY"]
    assert applies == [("APPLY", 10, 0), ("APPLY", 300, 0), ("APPLY", 600, 1), ("APPLY", 700, 0)]
    # the marker follows every item of its sample
    kinds = [(item[0], item[1]) for item in items]
    index = kinds.index(("APPLY", 300))
    assert all(stamp <= 300 for _, stamp in kinds[:index])
    assert all(stamp > 300 for _, stamp in kinds[index + 1:index + 20])


def test_cic_and_fir_against_direct_convolution():
    rng = np.random.default_rng(11)
    iq = rng.integers(-32768, 32768, (2400, 2))
    taps = rng.integers(-30000, 30000, chan.BANK_TAPS)
    channelizer = chan.Channelizer(0x2468ACE0, 0x1000, taps, 4, 0)
    used = taps[:128]
    mix, cic, fir = channelizer.process(iq)
    kernel = np.ones(8, dtype=np.int64)
    for _ in range(3):
        kernel = np.convolve(kernel, np.ones(8, dtype=np.int64))
    assert kernel.sum() == 4096
    for rail in (1, 2):
        full = np.convolve(mix[:, rail], kernel)[:mix.shape[0]]
        direct = (full[7::8] + (1 << 13)) >> 14
        assert np.array_equal(cic[:, rail], direct)
        acc = np.convolve(direct, used)[:direct.size][3::4]
        assert np.array_equal(fir[:, rail], np.clip((acc + (1 << 16)) >> 17, -32768, 32767))


def test_filter_length_follows_the_rate():
    # the first 32·D taps of the bank are used, so a tap just past them has no effect
    for decim, length in ((8, 256), (4, 128), (2, 64)):
        rng = np.random.default_rng(decim)
        iq = rng.integers(-20000, 20000, (8 * 4 * length, 2))
        last = impulse(length - 1)
        past = last.copy()
        past[length:] = 77777
        _, cic, fir = chan.Channelizer(0, 0, last, decim, 0).process(iq)
        _, _, fir_past = chan.Channelizer(0, 0, past, decim, 0).process(iq)
        assert np.array_equal(fir, fir_past)
        delayed = np.concatenate([np.zeros((length - 1, 2), dtype=np.int64), cic[:, 1:]])
        assert np.array_equal(fir[:, 1:], delayed[decim - 1::decim][:fir.shape[0]])
    with np.testing.assert_raises(ValueError):
        chan.Channelizer(0, 0, np.ones(64, dtype=np.int64), 4, 0)


def test_v4_full_taps_do_not_wrap():
    # every tap +131,071 and full-scale input at an NCO phase of 1/8 turn, at 2,400 sym/s
    taps = np.full(chan.BANK_TAPS, (1 << 17) - 1, dtype=np.int64)
    eighth = 1 << 29
    for q, sign in ((32767, 1), (-32767, -1)):
        channelizer = chan.Channelizer(0, eighth, taps, 8, 0)
        mix, cic, fir = channelizer.process(np.tile([32767, q], (8 * 8 * 300, 1)))
        rail = 1 if sign > 0 else 2
        settled = cic[-1, rail]
        assert np.all(cic[-256:, rail] == settled) and sign * settled > 19000
        exact = sum(int(t) * int(settled) for t in taps)
        assert abs(exact) > 1 << 39 and abs(exact) < 1 << 41

        # a 40-bit sum would wrap to the other sign and saturate the wrong way
        wrapped = ((exact + (1 << 39)) & ((1 << 40) - 1)) - (1 << 39)
        assert np.sign(wrapped) == -sign
        assert fir[-1, rail] == (32767 if sign > 0 else -32768)
