from ...fixed import out as demod_out

NORMAL = 0


def packets(carrier, items, lost=()):
    """Packets of one carrier as (tdata, tuser, tlast) lists, from the acceptor's replayed items.

    The packets at the indices in lost are dropped at the pool, which flags the next packet kept.
    """
    bursts = demod_out.pack(carrier, items)
    return demod_out.drop(bursts, set(lost)) if lost else bursts


def packet_words(carrier, info, payload_items):
    """One packet from its two info words and the decoder's (bits, fade, mismatch) items."""
    value = info[0] | info[1] << 32
    symbols = [((value >> (2 * n)) & 3, 0, 0) for n in range(32)] + list(payload_items)
    return demod_out.burst_words(carrier, NORMAL, symbols)
