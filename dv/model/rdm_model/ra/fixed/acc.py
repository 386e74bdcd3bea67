import numpy as np

from .. import air

HEADER_BITS = air.HEADER_BITS
CRC_BITS = air.CRC_BITS
RESOLVED_MAX = 32
INFO_ITEMS = 32

# OUTCOMES, as acc_outcome_e
OK = 0
CRC = 1
HEADER = 2
DUPLICATE = 3


def crc_register(bits):
    return air.crc16(bits)


def header_value(bits):
    return int(np.sum(np.asarray(bits[:HEADER_BITS], dtype=np.int64) << np.arange(HEADER_BITS)))


def crc_value(bits):
    """The received CRC field as the register it was taken from (bit P-16+j is register bit 15-j)."""
    tail = np.asarray(bits[-CRC_BITS:], dtype=np.int64)
    return int(np.sum(tail << (CRC_BITS - 1 - np.arange(CRC_BITS))))


def key_of(bits):
    """Entry of the resolved table, {H, F}."""
    return (header_value(bits) << 16) | crc_value(bits)


def check_header(value, replicas, num_slots, own_slot):
    """(ok, twin slot or None) of a header word; the zero fields are ignored."""
    count = value & 3
    slot_lo = (value >> 4) & 15
    slot_hi = (value >> 8) & 15
    if count != replicas:
        return False, None
    if own_slot not in (slot_lo, slot_hi):
        return False, None
    if replicas == 1:
        return slot_lo == slot_hi, None
    if slot_lo >= num_slots or slot_hi >= num_slots or slot_lo == slot_hi:
        return False, None
    return True, slot_hi if own_slot == slot_lo else slot_lo


class Acceptor:
    """Judges decoded bursts of one frame against CRC, header and the resolved table."""

    def __init__(self, replicas, num_slots):
        self.replicas = replicas
        self.num_slots = num_slots
        self.table = []

    def judge(self, bits, own_slot):
        """(outcome, twin slot or None)."""
        if crc_register(bits) != 0:
            return CRC, None
        ok, twin = check_header(header_value(bits), self.replicas, self.num_slots, own_slot)
        if not ok:
            return HEADER, None
        key = key_of(bits)
        if key in self.table:
            return DUPLICATE, None
        if len(self.table) < RESOLVED_MAX:
            self.table.append(key)
        return OK, twin


def info_words(number, slot, header, pass_number, start, offset):
    """The two words ahead of the payload: frame, slots and pass, then timing and offset."""
    word0 = ((number & 0xFFFF) | (slot & 15) << 16 | ((header >> 4) & 15) << 20
             | ((header >> 8) & 15) << 24 | (pass_number & 15) << 28)
    word1 = (start & 0xFFFF) | (offset & 0xFFFF) << 16
    return word0, word1


def replay(words, payload_items):
    """Items the acceptor sends to the output: OPEN, the info words as PAY items, the payload, CLOSE.

    payload_items are (bits, fade, mismatch) of the decoder.
    """
    value = words[0] | words[1] << 32
    items = [("OPEN",)]
    items.extend(("PAY", (value >> (2 * n)) & 3, 0, 0) for n in range(INFO_ITEMS))
    items.extend(("PAY", int(b), int(f), int(m)) for b, f, m in payload_items)
    items.append(("CLOSE", 0))
    return items
