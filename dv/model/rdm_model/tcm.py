import numpy as np

NUM_STATES = 16
NUM_INPUTS = 4   # (z1, z2) pairs, index z1 + 2*z2
NUM_POINTS = 8

POINTS = np.exp(1j * np.pi * np.arange(NUM_POINTS) / 4)


# ENCODER

def encoder_step(state, z1, z2):
    """One step of the systematic feedback encoder, returning (m, next_state)."""
    s1 = state & 1
    s2 = (state >> 1) & 1
    s3 = (state >> 2) & 1
    s4 = (state >> 3) & 1
    z0 = s1
    next_s1 = s2 ^ z0 ^ z2
    next_s2 = s3 ^ z1 ^ z2
    next_s3 = s4 ^ z2
    next_s4 = z0
    m = 4 * z2 + 2 * z1 + z0
    return m, next_s1 | (next_s2 << 1) | (next_s3 << 2) | (next_s4 << 3)


def termination_inputs(state):
    """Inputs (z1, z2) of the two symbols that return `state` to zero."""
    s1 = state & 1
    s2 = (state >> 1) & 1
    s3 = (state >> 2) & 1
    s4 = (state >> 3) & 1
    return [(s2 ^ s3, s1 ^ s2), (s2 ^ s4, s1)]


def payload_bits_per_block(rows, cols):
    return 2 * (rows * cols - 2)


def encode_block(bits, rows, cols):
    """Code symbols m (coded order) of one terminated block."""
    bits = np.asarray(bits, dtype=np.uint8)
    length = rows * cols
    if bits.size != payload_bits_per_block(rows, cols):
        raise ValueError("block needs %d bits, got %d"
                         % (payload_bits_per_block(rows, cols), bits.size))
    symbols = np.zeros(length, dtype=np.int64)
    state = 0
    for t in range(length - 2):
        symbols[t], state = encoder_step(state, int(bits[2 * t]), int(bits[2 * t + 1]))
    for t, (z1, z2) in enumerate(termination_inputs(state)):
        symbols[length - 2 + t], state = encoder_step(state, z1, z2)
    assert state == 0
    return symbols


# INTERLEAVER

def interleave_order(rows, cols):
    """order[j] is the coded index sent at transmission index j."""
    order = np.empty(rows * cols, dtype=np.int64)
    for r in range(rows):
        for c in range(cols):
            order[c * rows + r] = r * cols + c
    return order


def interleave(coded, rows, cols):
    return np.asarray(coded)[interleave_order(rows, cols)]


def deinterleave(received, rows, cols):
    received = np.asarray(received)
    coded = np.empty_like(received)
    coded[interleave_order(rows, cols)] = received
    return coded


# TRELLIS TABLES

def predecessor(state, u):
    """The state that input u = z1 + 2*z2 leads from into `state`."""
    n1 = state & 1
    n2 = (state >> 1) & 1
    n3 = (state >> 2) & 1
    n4 = (state >> 3) & 1
    z1 = u & 1
    z2 = u >> 1
    s1 = n4
    s2 = n1 ^ n4 ^ z2
    s3 = n2 ^ z1 ^ z2
    s4 = n3 ^ z2
    return s1 | (s2 << 1) | (s3 << 2) | (s4 << 3)


def _build_trellis():
    next_state = np.zeros((NUM_STATES, NUM_INPUTS), dtype=np.int64)
    output = np.zeros((NUM_STATES, NUM_INPUTS), dtype=np.int64)
    for state in range(NUM_STATES):
        for u in range(NUM_INPUTS):
            output[state, u], next_state[state, u] = encoder_step(state, u & 1, u >> 1)

    # predecessor of each state for each input u, so ties go to the smallest u
    prev_state = np.zeros((NUM_STATES, NUM_INPUTS), dtype=np.int64)
    prev_input = np.tile(np.arange(NUM_INPUTS, dtype=np.int64), (NUM_STATES, 1))
    for state in range(NUM_STATES):
        for u in range(NUM_INPUTS):
            prev_state[state, u] = predecessor(state, u)
    prev_output = output[prev_state, prev_input]
    return next_state, output, prev_state, prev_input, prev_output


NEXT_STATE, OUTPUT, PREV_STATE, PREV_INPUT, PREV_OUTPUT = _build_trellis()


# DECODER

def branch_metrics(d, erased=None):
    """Correlation metrics Re(d * exp(-j*pi*m/4)), shape (n, 8); erased rows are zero."""
    d = np.asarray(d, dtype=complex)
    metrics = np.real(d[:, None] * np.conj(POINTS)[None, :])
    if erased is not None:
        metrics[np.asarray(erased, dtype=bool)] = 0.0
    return metrics


def viterbi_block(d, rows, cols, erased=None):
    """Decode one terminated block of detected symbols in coded order.

    Returns (bits, decoded_points): the payload bits and the 8-PSK point m
    of every step on the surviving path. Ties go to the smallest input u.
    """
    length = rows * cols
    d = np.asarray(d, dtype=complex)
    if d.size != length:
        raise ValueError("block needs %d symbols" % length)
    metrics = branch_metrics(d, erased)

    path = np.full(NUM_STATES, -np.inf)
    path[0] = 0.0
    decisions = np.zeros((length, NUM_STATES), dtype=np.int64)
    for t in range(length):
        candidates = path[PREV_STATE] + metrics[t][PREV_OUTPUT]
        best = np.argmax(candidates, axis=1)
        decisions[t] = best
        path = candidates[np.arange(NUM_STATES), best]

    # traceback from state zero
    state = 0
    inputs = np.zeros(length, dtype=np.int64)
    points = np.zeros(length, dtype=np.int64)
    for t in range(length - 1, -1, -1):
        branch = decisions[t, state]
        inputs[t] = PREV_INPUT[state, branch]
        points[t] = PREV_OUTPUT[state, branch]
        state = PREV_STATE[state, branch]

    payload = inputs[:length - 2]
    bits = np.empty(2 * payload.size, dtype=np.uint8)
    bits[0::2] = payload & 1
    bits[1::2] = payload >> 1
    return bits, points


def hard_points(d):
    """Nearest 8-PSK point index of each detected symbol."""
    angle = np.angle(np.asarray(d, dtype=complex))
    return np.mod(np.round(angle / (np.pi / 4)).astype(np.int64), NUM_POINTS)


# BIT PACKING

def pack_words(bits):
    """Pack bits into 32-bit words, LSB first, last word zero-padded."""
    bits = np.asarray(bits, dtype=np.uint64)
    padded = np.zeros(-(-bits.size // 32) * 32, dtype=np.uint64)
    padded[:bits.size] = bits
    weights = np.uint64(1) << np.arange(32, dtype=np.uint64)
    return (padded.reshape(-1, 32) * weights).sum(axis=1).astype(np.uint32)


def unpack_words(words, num_bits):
    words = np.asarray(words, dtype=np.uint64)
    bits = (words[:, None] >> np.arange(32, dtype=np.uint64)[None, :]) & np.uint64(1)
    return bits.reshape(-1)[:num_bits].astype(np.uint8)


# FREE DISTANCE

def free_distance_squared():
    """Minimum squared Euclidean distance between two paths that leave a common
    state and merge again, for unit symbol energy."""
    import heapq

    distance = {}
    queue = []
    for start in range(NUM_STATES):
        for u_a in range(NUM_INPUTS):
            for u_b in range(NUM_INPUTS):
                if u_a == u_b:
                    continue
                step = abs(POINTS[OUTPUT[start, u_a]] - POINTS[OUTPUT[start, u_b]]) ** 2
                heapq.heappush(queue, (step, int(NEXT_STATE[start, u_a]),
                                       int(NEXT_STATE[start, u_b])))

    while queue:
        total, state_a, state_b = heapq.heappop(queue)
        if state_a == state_b:
            return total
        if distance.get((state_a, state_b), np.inf) <= total:
            continue
        distance[(state_a, state_b)] = total
        for u_a in range(NUM_INPUTS):
            for u_b in range(NUM_INPUTS):
                step = abs(POINTS[OUTPUT[state_a, u_a]] - POINTS[OUTPUT[state_b, u_b]]) ** 2
                heapq.heappush(queue, (total + step, int(NEXT_STATE[state_a, u_a]),
                                       int(NEXT_STATE[state_b, u_b])))
    raise RuntimeError("paths never merge")
