import numpy as np

from rdm_model import channel, config, tx
from rdm_model.fixed import shadow, vectors

LEVEL_DBFS = -12.0


def channel_set(rng, rate, hertz, **overrides):
    power = config.nominal_power(LEVEL_DBFS)
    settings = dict(symbol_rate=rate, freq_word=tx.word_from_frequency(hertz),
                    bank=shadow.RATE_CODE[rate], det_thr=int(power / 4), fade_thr=int(power / 16),
                    sync=tx.random_word(rng, 16), postamble=tx.random_word(rng, 16), rows=8,
                    cols=8, max_blocks=4, post_win=2, sync_thr=12, fade_limit=200)
    settings.update(overrides)
    return config.ChannelSet(**settings)


def bursts(rng, cs, starts, blocks=2, ebn0_db=30.0, tail=3000, offset_hz=0.0, sets=None):
    """Input samples with one burst at each start, of `cs` or of sets[n]; returns (iq, bursts)."""
    sets = sets or [cs] * len(starts)
    made, channels = [], []
    for burst_set, start in zip(sets, starts):
        fmt = tx.BurstFormat(burst_set.symbol_rate, burst_set.rows, burst_set.cols, blocks,
                             burst_set.sync, burst_set.postamble)
        made.append(tx.random_burst(fmt, rng))
        placement = channel.BurstPlacement(made[-1], start + 0.4, carrier_offset_hz=offset_hz,
                                           phase=rng.uniform(-np.pi, np.pi))
        channels.append(channel.Channel(burst_set.freq_word, LEVEL_DBFS, [placement]))
    sps = tx.samples_per_symbol(sets[-1].symbol_rate)
    total = int(starts[-1] + (made[-1].length + 1) * sps + tail)
    samples, _ = channel.synthesize(total, channels, rng, ebn0_db=ebn0_db)
    return channel.to_int16(samples).astype(np.int64), made


def payload_bits(burst_words):
    count = burst_words[0][0] & 0xFFFF
    bits = []
    for data, _, _ in burst_words[1:]:
        bits.extend((data >> n) & 1 for n in range(32))
    return np.array(bits[:count], dtype=np.uint8)


BANKS = vectors.coefficient_banks()
