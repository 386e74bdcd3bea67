import math

import numpy as np

CORDIC_ITER = 16
ANGLE_BITS = 22          # CORDIC angle unit is 2^-22 turn
ATAN = [int(math.floor(2.0 ** ANGLE_BITS * math.atan(2.0 ** -i) / (2 * math.pi) + 0.5))
        for i in range(CORDIC_ITER)]


# SCALAR OPERATORS

def rnd(value, shift):
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return low if value < low else high if value > high else value


def sym(value, limit):
    return -limit if value < -limit else limit if value > limit else value


def wrap(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def check(value, width, name):
    if not -(1 << (width - 1)) <= value < (1 << (width - 1)):
        raise OverflowError("%s = %d does not fit %d bits" % (name, value, width))
    return value


# ARRAY OPERATORS

def rnd_array(value, shift):
    value = np.asarray(value, dtype=np.int64)
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def wrap_array(value, width):
    value = np.asarray(value, dtype=np.int64) & ((1 << width) - 1)
    return np.where(value >> (width - 1) != 0, value - (1 << width), value)


def sat_array(value, width):
    return np.clip(value, -(1 << (width - 1)), (1 << (width - 1)) - 1)


# CORDIC

def rotate_steps(x, y, z):
    """Sixteen rotation steps driving z towards zero, on ints or int64 arrays."""
    if isinstance(x, np.ndarray):
        for i in range(CORDIC_ITER):
            up = z >= 0
            dx = y >> i
            dy = x >> i
            x, y, z = (np.where(up, x - dx, x + dx), np.where(up, y + dy, y - dy),
                       np.where(up, z - ATAN[i], z + ATAN[i]))
        return x, y, z
    for i in range(CORDIC_ITER):
        dx = y >> i
        dy = x >> i
        if z >= 0:
            x, y, z = x - dx, y + dy, z - ATAN[i]
        else:
            x, y, z = x + dx, y - dy, z + ATAN[i]
    return x, y, z


PHASOR_START = 39797     # round(2^16 over the CORDIC gain)


def phasor(theta):
    """rot(theta) of the detector for a 16-bit turn, about 2^14 (cos, sin)."""
    theta &= 0xFFFF
    quadrant = theta >> 14
    x, y = ((PHASOR_START, 0), (0, PHASOR_START),
            (-PHASOR_START, 0), (0, -PHASOR_START))[quadrant]
    x, y, _ = rotate_steps(x, y, 64 * (theta & 0x3FFF))
    return rnd(x, 2), rnd(y, 2)


def vector_angle(re, im):
    """arg of (re, im) as a signed 16-bit turn by the vectoring CORDIC."""
    if re == 0 and im == 0:
        return 0
    largest = max(abs(re), abs(im))
    shift = max(0, largest.bit_length() - 17)
    x = re >> shift
    y = im >> shift
    angle = 0
    if x < 0:
        x, y = -x, -y
        angle = 1 << 21
    x *= 4
    y *= 4
    for i in range(CORDIC_ITER):
        dx = y >> i
        dy = x >> i
        if y < 0:
            x, y, angle = x - dx, y + dy, angle - ATAN[i]
        else:
            x, y, angle = x + dx, y - dy, angle + ATAN[i]
    return wrap(rnd(angle, 6), 16)


def cmul(ar, ai, br, bi):
    return ar * br - ai * bi, ar * bi + ai * br
