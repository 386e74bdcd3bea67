import numpy as np
import pytest

from rdm_model import channel, tcm, tx


def small_format(rate=9600, blocks=2):
    return tx.BurstFormat(rate, rows=4, cols=8, num_blocks=blocks,
                          sync=(0, 1, 2, 3, 3, 2, 1, 0), postamble=(1, 1, 3, 3, 0, 2, 0, 2),
                          prefix_length=32)


def test_burst_is_one_differential_sequence():
    rng = np.random.default_rng(2)
    fmt = small_format()
    burst = tx.random_burst(fmt, rng)
    m = burst.differential
    assert np.all(m[:32] == 4)
    assert list(m[fmt.sync_start:fmt.payload_start]) == [2 * q for q in fmt.sync]
    assert list(m[fmt.postamble_start:]) == [2 * q for q in fmt.postamble]

    # theta_(-1) = 0, so the first prefix symbol is at phase pi
    assert burst.symbols[0] == pytest.approx(-1)
    steps = burst.symbols[1:] * np.conj(burst.symbols[:-1])
    assert np.allclose(steps, tcm.POINTS[m[1:]])

    # payload decodes from the sent symbols
    for block in range(fmt.num_blocks):
        start = fmt.payload_start + block * fmt.block_length
        coded = tcm.deinterleave(m[start:start + fmt.block_length], fmt.rows, fmt.cols)
        bits, _ = tcm.viterbi_block(tcm.POINTS[coded], fmt.rows, fmt.cols)
        share = burst.bits[block * fmt.bits_per_block:(block + 1) * fmt.bits_per_block]
        assert np.array_equal(bits, share)


def test_payload_padding():
    fmt = small_format()
    burst = tx.build_burst(fmt, np.ones(10, dtype=np.uint8))
    assert burst.bits.size == fmt.payload_bits == 2 * 2 * (32 - 2)
    assert burst.bits[:10].all() and not burst.bits[10:].any()
    with pytest.raises(ValueError):
        tx.build_burst(fmt, np.ones(fmt.payload_bits + 1, dtype=np.uint8))


def test_illegal_formats_are_refused():
    with pytest.raises(ValueError):
        tx.BurstFormat(9600, rows=3, cols=5, num_blocks=1, sync=(0,) * 8, postamble=(0,) * 8)
    with pytest.raises(ValueError):
        tx.BurstFormat(9600, rows=4, cols=4, num_blocks=1, sync=(0,) * 7, postamble=(0,) * 8)
    with pytest.raises(ValueError):
        tx.BurstFormat(1200, rows=4, cols=4, num_blocks=1, sync=(0,) * 8, postamble=(0,) * 8)


@pytest.mark.parametrize("rate", tx.SYMBOL_RATES)
def test_pulse_energy_and_isi_free_points(rate):
    sps = tx.samples_per_symbol(rate)
    taps = tx.pulse(sps)
    assert np.sum(taps ** 2) == pytest.approx(1.0, abs=1e-6)

    # neighbours vanish a quarter symbol either side of a pulse centre
    t = np.array([k + s * 0.25 for k in range(-8, 9) if k for s in (-1, 1)])
    assert np.max(np.abs(tx.rrc(t))) < 1e-12
    assert tx.rrc(np.array([0.25]))[0] > 0.5


def test_frequency_word():
    assert tx.frequency_from_word(tx.word_from_frequency(-123456.0)) == pytest.approx(-123456.0, abs=1e-3)
    assert tx.frequency_from_word(1 << 30) == pytest.approx(614400 / 4)
    assert tx.frequency_from_word(0x80000000) == pytest.approx(-307200)


def test_stream_is_reproducible_from_seed():
    def make(seed):
        rng = np.random.default_rng(seed)
        fmt = small_format()
        chan = channel.Channel(tx.word_from_frequency(20e3), -20.0, [
            channel.BurstPlacement(tx.random_burst(fmt, rng), 3000.5, 300.0,
                                   fading=channel.Fading(9600),
                                   deep_fades=[channel.DeepFade(40, 20)])])
        return channel.synthesize(40000, [chan], rng, ebn0_db=11.0)[0]
    assert np.array_equal(make(4), make(4))
    assert not np.array_equal(make(4), make(5))


def test_level_and_noise_power():
    rng = np.random.default_rng(8)
    fmt = tx.BurstFormat(2400, rows=16, cols=16, num_blocks=2, sync=(0,) * 8, postamble=(0,) * 8)
    chan = channel.Channel(0, -20.0, [channel.BurstPlacement(tx.random_burst(fmt, rng), 4096.0)])
    sps = tx.samples_per_symbol(2400)
    _, clean = channel.synthesize(fmt.length * sps + 8192, [chan], rng)
    body = clean[4096 + 20 * sps:4096 + (fmt.length - 20) * sps]
    expected = (32768 * 0.1) ** 2
    assert np.mean(np.abs(body) ** 2) == pytest.approx(expected, rel=0.05)

    # Eb/N0 = Es/(2 N0) with N0 the noise power per sample over the input rate
    sigma2 = channel.noise_variance(-20.0, 2400, 11.0)
    assert expected * sps / sigma2 == pytest.approx(2 * 10 ** 1.1)
    noisy, analog = channel.synthesize(200000, [channel.Channel(0, -20.0)], rng, noise_power=sigma2)
    assert np.mean(np.abs(analog) ** 2) == pytest.approx(sigma2, rel=0.02)


def test_quantization_saturates():
    q = channel.quantize(np.array([40000 - 50000j, 1.4 + 2.6j]))
    assert q[0] == 32767 - 32768j
    assert q[1] == 1 + 3j


def test_fading_statistics():
    rng = np.random.default_rng(21)
    fading = channel.Fading(9600, shadow_sigma_db=0.0)
    assert fading.doppler_hz == pytest.approx(416.0)
    gains = np.concatenate([channel.fading_gain(100000, fading, rng, sample_rate=38400.0)
                            for _ in range(10)])
    power = np.abs(gains) ** 2
    assert np.mean(power) == pytest.approx(1.0, rel=0.05)

    # K from the second and fourth moments of the envelope
    m2, m4 = np.mean(power), np.mean(power ** 2)
    root = np.sqrt(2 * m2 ** 2 - m4)
    k_est = root / (m2 - root)
    assert 10 * np.log10(k_est) == pytest.approx(10.0, abs=1.0)


def test_scattered_spectrum_ends_at_doppler():
    rng = np.random.default_rng(5)
    fs = 9600.0
    g = channel.clarke_process(1 << 16, fs, 416.0, rng)
    spectrum = np.abs(np.fft.fft(g * np.hanning(g.size))) ** 2
    f = np.abs(np.fft.fftfreq(g.size, 1 / fs))
    inside = spectrum[f <= 416.0].sum()
    outside = spectrum[f > 500.0].sum()
    assert outside < 1e-3 * inside
    assert np.mean(np.abs(g) ** 2) == pytest.approx(1.0, rel=0.15)


def test_shadowing_statistics():
    rng = np.random.default_rng(9)
    s = channel.shadow_amplitude(2_000_000, 614400, 9600, 2.0, 240.0, rng)
    level = 20 * np.log10(s)
    assert np.std(level) == pytest.approx(2.0, rel=0.2)
    sym = level[::64]
    lag = 240
    rho = np.corrcoef(sym[:-lag], sym[lag:])[0, 1]
    assert rho == pytest.approx(np.exp(-1), abs=0.15)


def test_deep_fade_depth():
    rng = np.random.default_rng(1)
    fmt = small_format(9600, blocks=4)
    burst = tx.random_burst(fmt, rng)
    sps = tx.samples_per_symbol(9600)
    plain, first = channel.place_burst(channel.BurstPlacement(burst, 10000.0), rng)
    faded, _ = channel.place_burst(channel.BurstPlacement(
        burst, 10000.0, deep_fades=[channel.DeepFade(50, 60, 30.0)]), rng)
    centre = tx.PULSE_SPAN * sps + 80 * sps
    ratio = np.abs(faded[centre]) / np.abs(plain[centre])
    assert ratio == pytest.approx(10 ** -1.5, rel=1e-6)
    after = tx.PULSE_SPAN * sps + 120 * sps
    assert faded[after] == pytest.approx(plain[after])
