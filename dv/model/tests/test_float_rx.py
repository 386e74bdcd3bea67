import numpy as np
import pytest

from rdm_model import ber, channel, float_rx, tcm, tx


def burst_format(rate, rng, blocks=2):
    return tx.BurstFormat(rate, rows=16, cols=8, num_blocks=blocks,
                          sync=tx.random_word(rng, 24), postamble=tx.random_word(rng, 16))


def receive_one(rate, seed, centre_hz, offset_hz, start_fraction, ebn0_db=None,
                deep_fade=None, postamble=True):
    rng = np.random.default_rng(seed)
    fmt = burst_format(rate, rng, blocks=3 if deep_fade else 2)
    burst = tx.random_burst(fmt, rng)
    if not postamble:
        burst.symbols = burst.symbols[:fmt.postamble_start]
    sps = tx.samples_per_symbol(rate)
    word = tx.word_from_frequency(centre_hz)
    placement = channel.BurstPlacement(burst, (40 + start_fraction) * sps,
                                       carrier_offset_hz=offset_hz, phase=1.0,
                                       deep_fades=[deep_fade] if deep_fade else [])
    chan = channel.Channel(word, -20.0, [placement])
    samples, _ = channel.synthesize((fmt.length + 120) * sps, [chan], rng, ebn0_db=ebn0_db)
    rx = float_rx.receive(samples, ber.default_set(fmt, freq_word=word))
    return fmt, burst, rx


@pytest.mark.parametrize("rate,centre,offset", [
    (2400, -151e3, 290.0), (4800, 23e3, -590.0), (9600, 270e3, 1190.0)])
def test_clean_burst_is_recovered_exactly(rate, centre, offset):
    fmt, burst, rx = receive_one(rate, rate, centre, offset, 0.37)
    assert len(rx.bursts) == 1
    out = rx.bursts[0]
    assert out.cause == float_rx.END_NORMAL
    assert out.bits.size == fmt.payload_bits
    assert np.array_equal(out.bits, burst.bits)
    assert not out.fade.any()
    assert np.array_equal(out.words(), tcm.pack_words(burst.bits))

    # Doppler estimate over the payload within 2% of Rs
    phi = np.array(rx.trace.phi[out.open_symbol:out.close_symbol])
    assert np.max(np.abs(phi / np.pi * rate - offset)) < 0.02 * rate


@pytest.mark.parametrize("rate", tx.SYMBOL_RATES)
def test_ber_smoke_awgn_11db(rate):
    rng = np.random.default_rng(500 + rate)
    fmt = tx.BurstFormat(rate, rows=16, cols=8, num_blocks=4,
                         sync=tx.random_word(rng, 24), postamble=tx.random_word(rng, 16))
    chan, samples = ber.stimulus(fmt, 3, 11.0, seed=rate, carrier_offset_hz=rate / 16)
    point, rx = ber.run_float(fmt, chan, samples)
    assert point.detected == point.bursts == 3
    assert [burst.cause for burst in rx.bursts] == [float_rx.END_NORMAL] * 3
    assert point.bits == 3 * 4 * 252
    assert point.ber <= 1e-3


def test_noise_alone_opens_no_burst():
    rng = np.random.default_rng(77)
    fmt = burst_format(9600, rng)
    sigma2 = channel.noise_variance(-20.0, 9600, 11.0)
    samples, _ = channel.synthesize(64 * 4000, [channel.Channel(0, -20.0)], rng, noise_power=sigma2)
    rx = float_rx.receive(samples, ber.default_set(fmt))
    assert len(rx.trace.soft) > 3900
    assert rx.bursts == []


def test_missing_postamble_ends_as_no_postamble():
    # With no noise at all the decaying pulse tail alone can pass the
    # postamble test, because it is gated only by its window, so noise is added.
    fmt, burst, rx = receive_one(9600, 3, 0.0, 300.0, 0.5, ebn0_db=20.0, postamble=False)
    assert len(rx.bursts) == 1
    out = rx.bursts[0]
    assert out.cause == float_rx.END_NO_POSTAMBLE
    assert np.array_equal(out.bits, burst.bits)


def test_decoding_resumes_after_deep_fade():
    # 30 dB for 100 symbols from payload symbol 20, at 11 dB Eb/N0
    rng = np.random.default_rng(0)
    fmt = burst_format(9600, rng, blocks=3)
    fade = channel.DeepFade(fmt.payload_start + 20, 100, 30.0)
    fmt, burst, rx = receive_one(9600, 0, 50e3, 600.0, 0.2, ebn0_db=11.0, deep_fade=fade)
    assert len(rx.bursts) == 1
    out = rx.bursts[0]
    assert out.cause == float_rx.END_NORMAL
    assert out.fade.any()

    # blocks sent entirely from 20 symbols after the fade decode cleanly
    resume = fade.start_symbol + fade.length + 20 - fmt.payload_start
    first_clean = -(-resume // fmt.block_length)
    assert first_clean < fmt.num_blocks
    lo = first_clean * fmt.bits_per_block
    assert np.array_equal(out.bits[lo:], burst.bits[lo:])


@pytest.mark.parametrize("seed", range(3, 9))
def test_missing_postamble_before_silence(seed):
    # Known to fail for some seeds: the postamble test is gated only by its
    # window, and a decaying pulse tail followed by exact zeros can pass it.
    fmt, burst, rx = receive_one(9600, seed, 0.0, 300.0, 0.5, postamble=False)
    assert [b.cause for b in rx.bursts] == [float_rx.END_NO_POSTAMBLE]


def test_weak_burst_close_after_strong_one():
    # The weak burst starts 24 symbols after the strong one ends, before
    # present falls, at the opposite Doppler offset.
    rng = np.random.default_rng(11)
    fmt = burst_format(9600, rng)
    sps = tx.samples_per_symbol(9600)
    strong = tx.random_burst(fmt, rng)
    weak = tx.random_burst(fmt, rng)
    first = 40 * sps + 0.3
    second = first + (fmt.length + 24) * sps + 0.6
    channels = [channel.Channel(0, -18.0, [channel.BurstPlacement(strong, first, 1200.0, 0.5)]),
                channel.Channel(0, -38.0, [channel.BurstPlacement(weak, second, -1200.0, 2.0)])]
    noise = channel.noise_variance(-38.0, 9600, 20.0)
    samples, _ = channel.synthesize(int(second) + (fmt.length + 60) * sps, channels, rng,
                                    noise_power=noise)
    cfg = ber.default_set(fmt, level_dbfs=-38.0)
    rx = float_rx.receive(samples, cfg)
    present = np.array(rx.present)
    gap = slice(int(float_rx.symbol_centre(first + fmt.length * sps, 9600)) // 8,
                int(float_rx.symbol_centre(second, 9600)) // 8)
    assert present[gap].all()
    assert [burst.cause for burst in rx.bursts] == [float_rx.END_NORMAL] * 2
    assert np.array_equal(rx.bursts[1].bits, weak.bits)


def test_score_counts_missed_bursts_apart():
    rng = np.random.default_rng(5)
    sent = [rng.integers(0, 2, 504, dtype=np.uint8) for _ in range(3)]
    first = sent[0].copy()
    first[[3, 100]] ^= 1
    delivered = [rng.integers(0, 2, 504, dtype=np.uint8), first, sent[2][:252]]
    point = ber.score(sent, delivered)
    assert point.matches == [1, None, 2]
    assert (point.bursts, point.detected) == (3, 2)
    assert (point.bits, point.errors, point.missed_bits) == (1008, 2 + 252, 504)
    assert point.ber == 254 / 1008
    assert point.ber_with_missed == (254 + 504) / 1512
