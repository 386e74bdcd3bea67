RATES = (2400, 4800, 9600)
RATE_UNITS = (1, 2, 4)
FIR_DECIM = (8, 4, 2)
RATE_CODE = {2400: 0, 4800: 1, 9600: 2}

FIELDS = ("ENABLE", "RATE", "BANK", "FREQ", "DET_THR", "FADE_THR", "ACQ_STEP", "N_TRACK",
          "N_MAX", "FADE_STEP", "ROWS", "COLS", "MAX_BLOCKS", "SYNC_LEN", "SYNC_THR",
          "POST_LEN", "POST_THR", "POST_WIN", "FADE_LIMIT", "SYNC", "POST")

DISABLED = {"ENABLE": 0, "RATE": 0, "BANK": 0, "FREQ": 0}


def _symbols(low, high):
    value = (low & 0xFFFFFFFF) | ((high & 0xFFFFFFFF) << 32)
    return tuple((value >> (2 * i)) & 3 for i in range(32))


def _words(symbols):
    value = 0
    for i, q in enumerate(symbols):
        value |= (int(q) & 3) << (2 * i)
    return value & 0xFFFFFFFF, (value >> 32) & 0xFFFFFFFF


def from_words(words):
    """Shadow words 0 to 11 as the host writes them, to the set's fields."""
    w = [int(v) & 0xFFFFFFFF for v in words]
    return {
        "ENABLE": w[0] & 1,
        "RATE": (w[0] >> 1) & 3,
        "BANK": (w[0] >> 4) & 7,
        "FREQ": w[1],
        "DET_THR": w[2],
        "FADE_THR": w[3],
        "ACQ_STEP": w[4] & 7,
        "N_TRACK": (w[4] >> 8) & 0xFF,
        "N_MAX": (w[4] >> 16) & 0x3FF,
        "FADE_STEP": (w[4] >> 26) & 0x3F,
        "ROWS": w[5] & 0x1F,
        "COLS": (w[5] >> 8) & 0x1F,
        "MAX_BLOCKS": (w[5] >> 16) & 0x3F,
        "SYNC_LEN": w[6] & 0x3F,
        "SYNC_THR": (w[6] >> 8) & 0x1F,
        "POST_LEN": w[7] & 0x3F,
        "POST_THR": (w[7] >> 8) & 0x1F,
        "POST_WIN": (w[7] >> 16) & 7,
        "FADE_LIMIT": (w[7] >> 20) & 0xFFF,
        "SYNC": _symbols(w[8], w[9]),
        "POST": _symbols(w[10], w[11]),
    }


def to_words(fields):
    f = dict(fields)
    sync_lo, sync_hi = _words(f.get("SYNC", ()))
    post_lo, post_hi = _words(f.get("POST", ()))
    return [
        (f["ENABLE"] & 1) | ((f["RATE"] & 3) << 1) | ((f["BANK"] & 7) << 4),
        f["FREQ"] & 0xFFFFFFFF,
        f.get("DET_THR", 0) & 0xFFFFFFFF,
        f.get("FADE_THR", 0) & 0xFFFFFFFF,
        (f.get("ACQ_STEP", 0) & 7) | ((f.get("N_TRACK", 0) & 0xFF) << 8)
        | ((f.get("N_MAX", 0) & 0x3FF) << 16) | ((f.get("FADE_STEP", 0) & 0x3F) << 26),
        (f.get("ROWS", 0) & 0x1F) | ((f.get("COLS", 0) & 0x1F) << 8)
        | ((f.get("MAX_BLOCKS", 0) & 0x3F) << 16),
        (f.get("SYNC_LEN", 0) & 0x3F) | ((f.get("SYNC_THR", 0) & 0x1F) << 8),
        (f.get("POST_LEN", 0) & 0x3F) | ((f.get("POST_THR", 0) & 0x1F) << 8)
        | ((f.get("POST_WIN", 0) & 7) << 16) | ((f.get("FADE_LIMIT", 0) & 0xFFF) << 20),
        sync_lo, sync_hi, post_lo, post_hi,
    ]


def from_channel_set(channel_set):
    """Fields of a transmitter-side ChannelSet (rdm_model.config)."""
    return from_words(channel_set.words())


def refusal(fields):
    """Reason the set's own fields make admission refuse it, or None.

    The rate budget and the page pool involve every channel and are checked
    by the caller.
    """
    f = fields
    if not f["ENABLE"]:
        return None
    rows, cols = f["ROWS"], f["COLS"]
    if f["RATE"] > 2:
        return "rate"
    if not (1 <= rows <= 16 and 1 <= cols <= 16) or rows * cols < 16:
        return "shape"
    if rows * cols < f["POST_LEN"] + f["POST_WIN"]:
        return "shape shorter than postamble window"
    if not (8 <= f["SYNC_LEN"] <= 32 and 8 <= f["POST_LEN"] <= 32):
        return "pattern length"
    if f["POST_WIN"] > 4 or not 1 <= f["MAX_BLOCKS"] <= 32:
        return "window or block count"
    if not 1 <= f["ACQ_STEP"] <= 4 or f["N_TRACK"] == 0 or f["N_MAX"] < f["N_TRACK"]:
        return "timing"
    if f["FADE_STEP"] == 0 or f["FADE_LIMIT"] == 0 or f["FADE_THR"] > f["DET_THR"]:
        return "fade"
    return None


def flush_set(waiting_commit, frozen, written):
    """The set a flush applies.

    Shadow writes are refused outside IDLE, so a flush accepted in WAIT_IDLE finds the store
    still holding the set its commit froze, and it applies that set. Otherwise the store
    holds what the host wrote before the flush.
    """
    return frozen if waiting_commit else written


def units(fields):
    return RATE_UNITS[fields["RATE"]] if fields["ENABLE"] else 0


def quota(fields):
    if not fields["ENABLE"]:
        return 0
    words = 1 + -(-fields["MAX_BLOCKS"] * (fields["ROWS"] * fields["COLS"] - 2) // 16)
    return -(-words // 16) + 1
