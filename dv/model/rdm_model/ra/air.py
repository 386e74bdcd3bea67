from dataclasses import dataclass

import numpy as np

from .. import tcm, tx

STORED_SPS = 4
MAX_FRAME_SYMBOLS = 2048
HEADER_BITS = 16
CRC_BITS = 16
CRC_POLY = 0x1021
CRC_INIT = 0xFFFF

# HEADER FIELDS
REPLICAS_LSB, REPLICAS_WIDTH = 0, 2
SLOT_LO_LSB, SLOT_LO_WIDTH = 4, 4
SLOT_HI_LSB, SLOT_HI_WIDTH = 8, 4

# HEADER CHECK RESULTS
HEADER_OK = "ok"
HEADER_REPLICAS = "replica count"
HEADER_OWN_SLOT = "own slot"
HEADER_TWIN_RANGE = "twin slot outside the frame"
HEADER_SAME_SLOTS = "replica slots equal"
HEADER_SPLIT_SLOTS = "replica slots differ"

# A fixed word for the standard test configuration, drawn once from seed 32.
STANDARD_SYNC = tuple(int(q) for q in np.random.default_rng(32).integers(0, 4, 32))


@dataclass(frozen=True)
class FrameFormat:
    symbol_rate: int = 9600
    num_slots: int = 16
    slot_length: int = 128
    guard: int = 4
    sync: tuple = STANDARD_SYNC
    rows: int = 8
    cols: int = 10
    replicas: int = 2

    def __post_init__(self):
        tx.samples_per_symbol(self.symbol_rate)
        if not 2 <= self.num_slots <= 16:
            raise ValueError("N_S must be 2 to 16")
        if not 48 <= self.slot_length <= 128:
            raise ValueError("L_S must be 48 to 128")
        if self.num_slots * self.slot_length > MAX_FRAME_SYMBOLS:
            raise ValueError("frame over %d symbols" % MAX_FRAME_SYMBOLS)
        if not 16 <= len(self.sync) <= 32 or any(not 0 <= int(q) <= 3 for q in self.sync):
            raise ValueError("sync word takes 16 to 32 values in 0..3")
        if not (1 <= self.rows <= 16 and 1 <= self.cols <= 16):
            raise ValueError("R and C must be 1 to 16")
        if self.rows * self.cols < 18:
            raise ValueError("R*C below 18 leaves no room for header and CRC")
        if not 0 <= self.guard <= 8:
            raise ValueError("G must be 0 to 8")
        if len(self.sync) + self.rows * self.cols + 2 * self.guard > self.slot_length:
            raise ValueError("burst and guards do not fit the slot")
        if self.replicas not in (1, 2):
            raise ValueError("one or two replicas")

    @property
    def sync_length(self):
        return len(self.sync)

    @property
    def block_length(self):
        return self.rows * self.cols

    @property
    def burst_length(self):
        return self.sync_length + self.block_length

    @property
    def payload_bits(self):
        return tcm.payload_bits_per_block(self.rows, self.cols)

    @property
    def user_bits(self):
        return self.payload_bits - HEADER_BITS - CRC_BITS

    @property
    def frame_symbols(self):
        return self.num_slots * self.slot_length

    @property
    def frame_samples(self):
        return STORED_SPS * self.frame_symbols

    @property
    def input_sps(self):
        return tx.samples_per_symbol(self.symbol_rate)

    def slot_start(self, slot):
        """First stored sample of a slot."""
        return STORED_SPS * slot * self.slot_length

    def burst_start(self, slot, delta):
        """Pulse peak of a burst's first symbol, in symbols from the frame start."""
        return slot * self.slot_length + self.guard + delta


# CRC

def crc16(bits, register=CRC_INIT):
    for bit in np.asarray(bits, dtype=np.uint8):
        feedback = ((register >> 15) & 1) ^ int(bit)
        register = (register << 1) & 0xFFFF
        if feedback:
            register ^= CRC_POLY
    return register


def crc_ok(payload):
    return crc16(payload) == 0


# HEADER

@dataclass(frozen=True)
class Header:
    replicas: int
    slot_lo: int
    slot_hi: int

    @property
    def value(self):
        return ((self.replicas & 3) << REPLICAS_LSB | (self.slot_lo & 15) << SLOT_LO_LSB
                | (self.slot_hi & 15) << SLOT_HI_LSB)

    def bits(self):
        return ((self.value >> np.arange(HEADER_BITS)) & 1).astype(np.uint8)


def parse_header(payload):
    bits = np.asarray(payload[:HEADER_BITS], dtype=np.int64)
    value = int(np.sum(bits << np.arange(HEADER_BITS)))

    def field(lsb, width):
        return (value >> lsb) & ((1 << width) - 1)

    return Header(field(REPLICAS_LSB, REPLICAS_WIDTH), field(SLOT_LO_LSB, SLOT_LO_WIDTH),
                  field(SLOT_HI_LSB, SLOT_HI_WIDTH))


def check_header(header, fmt, own_slot):
    """(result, twin slot). The twin is None with one replica or on a failure.

    The zero fields are not checked.
    """
    if header.replicas != fmt.replicas:
        return HEADER_REPLICAS, None
    if own_slot not in (header.slot_lo, header.slot_hi):
        return HEADER_OWN_SLOT, None
    if fmt.replicas == 1:
        if header.slot_lo != header.slot_hi:
            return HEADER_SPLIT_SLOTS, None
        return HEADER_OK, None
    if header.slot_lo >= fmt.num_slots or header.slot_hi >= fmt.num_slots:
        return HEADER_TWIN_RANGE, None
    if header.slot_lo == header.slot_hi:
        return HEADER_SAME_SLOTS, None
    twin = header.slot_hi if own_slot == header.slot_lo else header.slot_lo
    return HEADER_OK, twin


def header_for(fmt, slots):
    slots = sorted(int(s) for s in slots)
    if len(slots) != fmt.replicas:
        raise ValueError("format sends %d replicas" % fmt.replicas)
    return Header(fmt.replicas, slots[0], slots[-1])


# PAYLOAD

def build_payload(fmt, header, user):
    """Header, user data and CRC, P bits."""
    user = np.asarray(user, dtype=np.uint8)
    if user.size != fmt.user_bits:
        raise ValueError("format carries %d user bits" % fmt.user_bits)
    body = np.concatenate([header.bits(), user])
    register = crc16(body)
    check = ((register >> (15 - np.arange(CRC_BITS))) & 1).astype(np.uint8)
    return np.concatenate([body, check])


def random_payload(fmt, rng, slots):
    return build_payload(fmt, header_for(fmt, slots),
                         rng.integers(0, 2, fmt.user_bits, dtype=np.uint8))


# BURST SYMBOLS

def differential_symbols(fmt, payload):
    """m_k of the whole burst: the sync word as 2q, then the interleaved block."""
    coded = tcm.encode_block(payload, fmt.rows, fmt.cols)
    return np.concatenate([2 * np.asarray(fmt.sync, dtype=np.int64),
                           tcm.interleave(coded, fmt.rows, fmt.cols)])


def burst_symbols(fmt, payload):
    """(m, a): differential symbols and unit-amplitude a_k, with theta_(-1) = 0."""
    m = differential_symbols(fmt, payload)
    return m, tcm.POINTS[np.mod(np.cumsum(m), tcm.NUM_POINTS)]


def sync_reference(fmt):
    """a_k·conj(a_(k-1)) of sync symbols 1 to L_sync - 1."""
    return np.exp(0.5j * np.pi * np.asarray(fmt.sync[1:], dtype=float))


# PULSE

def _stored_norm():
    taps = tx.rrc((np.arange(2 * tx.PULSE_SPAN * STORED_SPS + 1) - tx.PULSE_SPAN * STORED_SPS)
                  / STORED_SPS)
    return float(np.sqrt(np.sum(taps ** 2)))


STORED_NORM = _stored_norm()


def pulse_at(t, span=tx.PULSE_SPAN):
    """Unit-energy RRC at 4 sps (tx.pulse's scaling) at t symbols, zero beyond span."""
    t = np.asarray(t, dtype=float)
    return np.where(np.abs(t) <= span, tx.rrc(t) / STORED_NORM, 0.0)
