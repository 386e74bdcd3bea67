from dataclasses import dataclass

from .config import CarrierSet

BUILDS = {"large": dict(carriers=4, banks=4, pool_words=2048),
          "small": dict(carriers=1, banks=2, pool_words=512)}

CYCLES_PER_SAMPLE = 100
PAGE_WORDS = 16
S_MAX = 21376

# APPLY STATES
IDLE = 0
PENDING = 1
DRAINING = 2

# REFUSALS, each the first rule of Control, Admission that fails
CARRIER = "carrier not below NUM_CAR"
BITS = "both or neither of COMMIT and FLUSH"
NOT_IDLE = "COMMIT while not IDLE"
RATE = "RATE is 3"
BANK = "BANK not below RA_BANKS"
SLOTS = "N_S outside 2 to 16"
SLOT_LEN = "L_S outside 48 to 128"
FRAME = "N_S·L_S over 2,048"
GUARD = "G over 8"
SYNC_LEN = "L_sync outside 16 to 32"
ROWS = "R outside 1 to 16"
COLS = "C outside 1 to 16"
BLOCK = "R·C below 18"
FIT = "L_sync + R·C + 2G over L_S"
REPLICAS = "REPLICAS neither 1 nor 2"
I_MAX = "I_MAX outside 1 to 8"
SEG = "SEG outside 3 to 7"
QUOTA = "QUOTA below one packet"
BOUND = "bound over the frame period"
ACTIVE_BOUND = "active bound over the new frame period"
POOL = "pool sum over the pool"


def step_cycles(slot_len, block):
    return 104 * slot_len + 8 * block + 7168


def bound(cfg, carriers):
    if not cfg.enable:
        return 0
    return cfg.i_max * cfg.num_slots * (step_cycles(cfg.slot_len, cfg.block_length)
                                        + (carriers - 1) * S_MAX)


def period(cfg):
    return cfg.num_slots * cfg.slot_len * (256 >> cfg.rate) * CYCLES_PER_SAMPLE


def min_pages(cfg):
    words = 3 + -(-(cfg.block_length - 2) // PAGE_WORDS)
    return -(-words // PAGE_WORDS)


def quota(cfg):
    return cfg.quota if cfg.enable else 0


def geometry_refusal(cfg, banks):
    """The first geometry or range rule an enabled set fails, or None."""
    checks = (
        (cfg.rate == 3, RATE),
        (cfg.bank >= banks, BANK),
        (not 2 <= cfg.num_slots <= 16, SLOTS),
        (not 48 <= cfg.slot_len <= 128, SLOT_LEN),
        (cfg.num_slots * cfg.slot_len > 2048, FRAME),
        (cfg.guard > 8, GUARD),
        (not 16 <= cfg.sync_len <= 32, SYNC_LEN),
        (not 1 <= cfg.rows <= 16, ROWS),
        (not 1 <= cfg.cols <= 16, COLS),
        (cfg.rows * cfg.cols < 18, BLOCK),
        (cfg.sync_len + cfg.block_length + 2 * cfg.guard > cfg.slot_len, FIT),
        (cfg.replicas not in (1, 2), REPLICAS),
        (not 1 <= cfg.i_max <= 8, I_MAX),
        (not 3 <= cfg.seg <= 7, SEG),
        (cfg.quota < min_pages(cfg), QUOTA),
    )
    for failed, reason in checks:
        if failed:
            return reason
    return None


# every field zero, as after reset
RESET_SET = CarrierSet(rate=0, num_slots=0, slot_len=0, i_max=0, replicas=0, seg=0, sync_len=0)


@dataclass
class CarrierControl:
    active: CarrierSet = RESET_SET
    shadow: CarrierSet = RESET_SET
    state: int = IDLE
    active_bound: int = 0
    previous_quota: int = 0
    held: int = 0

    def in_force(self):
        if self.state == DRAINING:
            return max(quota(self.active), self.previous_quota)
        return quota(self.active)


class Control:
    """Host view of control: shadow and active sets, apply states and admission.

    The caller moves the apply states itself (apply, drained), because when they change
    depends on the frame boundaries and markers of the case.
    """

    def __init__(self, build):
        self.build = build
        self.carriers = BUILDS[build]["carriers"]
        self.banks = BUILDS[build]["banks"]
        self.pool_pages = BUILDS[build]["pool_words"] // PAGE_WORDS
        self.car = [CarrierControl() for _ in range(self.carriers)]

    def charge(self, carrier, commanded=None):
        c = self.car[carrier]
        charges = [c.in_force(), c.held]
        if commanded is not None:
            charges.append(quota(commanded))
        elif c.state == PENDING:
            charges.append(quota(c.shadow))
        return max(charges)

    def pages_used(self):
        return sum(self.charge(n) for n in range(self.carriers))

    def refusal(self, carrier, commit, flush):
        """Why a COMMAND would be refused, or None. Changes nothing."""
        if carrier >= self.carriers:
            return CARRIER
        if commit == flush:
            return BITS
        c = self.car[carrier]
        if commit and c.state != IDLE:
            return NOT_IDLE
        cfg = c.shadow
        if not cfg.enable:
            return None
        reason = geometry_refusal(cfg, self.banks)
        if reason:
            return reason
        if bound(cfg, self.carriers) > period(cfg):
            return BOUND
        if commit and c.active.enable and c.active_bound > period(cfg):
            return ACTIVE_BOUND
        total = sum(self.charge(n, cfg if n == carrier else None) for n in range(self.carriers))
        if total > self.pool_pages:
            return POOL
        return None

    def command(self, carrier, commit, flush):
        reason = self.refusal(carrier, commit, flush)
        if reason is None:
            self.car[carrier].state = PENDING
        return reason

    def write_refused(self, carrier):
        return self.car[carrier].state == PENDING

    def apply(self, carrier):
        """The pending set becomes active; returns whether a channelizer field changed."""
        c = self.car[carrier]
        old, new = c.active, c.shadow
        c.previous_quota = c.in_force()
        c.active = new
        c.active_bound = bound(new, self.carriers)
        c.state = DRAINING
        return chan_fields(old) != chan_fields(new)

    def drained(self, carrier):
        self.car[carrier].state = IDLE

    def bank_locked(self, bank):
        for c in self.car:
            if c.active.enable and c.active.bank == bank:
                return True
            if c.state == PENDING and c.shadow.enable and c.shadow.bank == bank:
                return True
        return False


def chan_fields(cfg):
    return (cfg.enable, cfg.rate, cfg.bank, cfg.freq & 0xFFFFFFFF)


def state_word(control, carrier, marker_due=False, collecting=False, in_sic=False):
    """STATE of a carrier."""
    c = control.car[carrier]
    return (c.state | int(marker_due) << 2 | c.active.enable << 4 | c.active.rate << 5
            | c.active.bank << 8 | int(collecting) << 12 | int(in_sic) << 13)


def quota_word(control, carrier):
    c = control.car[carrier]
    return c.in_force() | c.held << 16


def largest_i_max(cfg, carriers):
    """The largest I_MAX (1 to 8) whose bound fits the frame period, or 0."""
    admitted = [i for i in range(1, 9)
                if i * cfg.num_slots * (step_cycles(cfg.slot_len, cfg.block_length)
                                        + (carriers - 1) * S_MAX) <= period(cfg)]
    return max(admitted, default=0)


def sic_spacing(cfg, carriers):
    """S_sic of Minimum sample spacing, cycles an input sample."""
    work = cfg.i_max * (step_cycles(cfg.slot_len, cfg.block_length) + (carriers - 1) * S_MAX)
    return -(-work // (cfg.slot_len * (256 >> cfg.rate)))
