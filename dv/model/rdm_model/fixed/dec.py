import numpy as np

from .arith import rnd

NUM_STATES = 16
PM_WIDTH = 20
PM_START = -(1 << 18)


def predecessor(state, u):
    n1, n2, n3, n4 = state & 1, (state >> 1) & 1, (state >> 2) & 1, (state >> 3) & 1
    z1, z2 = u & 1, u >> 1
    s1 = n4
    s2 = n1 ^ n4 ^ z2
    s3 = n2 ^ z1 ^ z2
    s4 = n3 ^ z2
    return s1 | (s2 << 1) | (s3 << 2) | (s4 << 3)


PRED = np.array([[predecessor(s, u) for u in range(4)] for s in range(NUM_STATES)],
                dtype=np.int64)
POINT = 2 * np.arange(4, dtype=np.int64)[None, :] + (PRED & 1)   # m = 4*z2 + 2*z1 + s1(p)


def branch_metrics(i, q):
    """BM_0..BM_7 of one soft symbol."""
    m = [256 * i, 181 * (i + q), 256 * q, 181 * (q - i)]
    m += [-v for v in m]
    return [rnd(v, 6) for v in m]


def hard_decision(metrics):
    return int(np.argmax(metrics))


def decode_block(cells, rows, cols):
    """Decode one block read in row order; cells are (I, Q, fade).

    Returns (u, fade, mismatch) for symbols t = 0 .. R*C - 3.
    """
    length = rows * cols
    if len(cells) != length:
        raise ValueError("block needs %d cells" % length)
    metrics = np.array([branch_metrics(i, q) for i, q, _ in cells], dtype=np.int64)
    fade = np.array([f for _, _, f in cells], dtype=np.int64)
    hard = np.argmax(metrics, axis=1)
    used = np.where(fade[:, None] != 0, 0, metrics)

    # add, compare, select
    path = np.full(NUM_STATES, PM_START, dtype=np.int64)
    path[0] = 0
    survivors = np.zeros((length, NUM_STATES), dtype=np.int64)
    limit = 1 << (PM_WIDTH - 1)
    for t in range(length):
        candidates = path[PRED] + used[t][POINT]
        best = np.argmax(candidates, axis=1)
        survivors[t] = best
        path = candidates[np.arange(NUM_STATES), best]
        if path.max() >= limit or path.min() < -limit:
            raise OverflowError("path metric exceeds %d bits" % PM_WIDTH)

    # traceback from state 0
    state = 0
    inputs = np.zeros(length, dtype=np.int64)
    points = np.zeros(length, dtype=np.int64)
    for t in range(length - 1, -1, -1):
        u = survivors[t, state]
        inputs[t] = u
        points[t] = POINT[state, u]
        state = PRED[state, u]

    keep = length - 2
    return inputs[:keep], fade[:keep], (points[:keep] != hard[:keep]).astype(np.int64)


def run(jobs):
    """Decoder output items for a sequence of one channel's jobs.

    Jobs: ("OPEN", ...), ("BLOCK", half, R, C, cells, ...), ("CLOSE", cause, ...)
    and ("APPLY", flush, ...). Items: ("OPEN",), ("PAY", bits, fade, mismatch),
    ("CLOSE", cause) and ("APPLY",).
    """
    items = []
    for job in jobs:
        kind = job[0]
        if kind == "OPEN":
            items.append(("OPEN",))
        elif kind == "BLOCK":
            _, _, rows, cols, cells = job[:5]
            for u, fade, mismatch in zip(*decode_block(cells, rows, cols)):
                items.append(("PAY", int(u), int(fade), int(mismatch)))
        elif kind == "CLOSE":
            items.append(("CLOSE", job[1]))
        elif kind == "APPLY":
            items.append(("APPLY",))
        else:
            raise ValueError("unknown job %r" % (kind,))
    return items
