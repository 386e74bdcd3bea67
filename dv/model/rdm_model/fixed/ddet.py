from .arith import check, cmul, phasor, rnd, sat, sym, vector_angle

DOP_K = 6
NORM_C = 1
LEVEL_FRAC = 8
LEVEL_K = 5
DET_PRE_W = 12
D2_W = 13
SOFT_BITS = 6
SOFT_MAX = 63


class Soft:
    __slots__ = ("j", "stamp", "i", "q", "present", "d2", "phi")

    def __init__(self, j, stamp, i, q, present, d2, phi):
        self.j = j
        self.stamp = stamp
        self.i = i
        self.q = q
        self.present = present
        self.d2 = d2
        self.phi = phi


class Detector:
    """Doppler and differential detector of one channel from its restart."""

    def __init__(self):
        self.z_re = 0
        self.z_im = 0
        self.y_prev = (0, 0)
        self.prev_present = 0
        self.prev_track = 0
        self.level = 0                  # level exponent average, 8 fractional bits

    def step(self, symbol):
        (mr, mi), (pr, pi) = symbol.minus, symbol.plus

        # data stripping and Doppler average
        z_re, z_im = cmul(pr, pi, mr, -mi)
        check(z_re, 37, "z")
        check(z_im, 37, "z")
        if self.prev_track and not symbol.track:
            self.z_re = self.z_im = 0
        if symbol.present:
            if not symbol.track and not self.prev_present:
                self.z_re = self.z_im = 0
            self.z_re += (z_re - self.z_re) >> DOP_K
            self.z_im += (z_im - self.z_im) >> DOP_K
        self.prev_present = symbol.present
        self.prev_track = symbol.track

        # angle and phasors
        phi = vector_angle(self.z_re, self.z_im)
        p1 = phasor(phi)
        p2 = phasor(-2 * phi)

        # pseudo-matched filter
        rot_re, rot_im = cmul(mr, mi, p1[0], p1[1])
        y = (check(pr + rnd(rot_re, 14), 20, "y"), check(pi + rnd(rot_im, 14), 20, "y"))

        # differential detection and normalization
        d_re, d_im = cmul(y[0], y[1], self.y_prev[0], -self.y_prev[1])
        check(d_re, 41, "d")
        check(d_im, 41, "d")
        self.y_prev = y
        if not symbol.track:
            self.level = symbol.level << LEVEL_FRAC
        else:
            self.level += ((symbol.level << LEVEL_FRAC) - self.level) >> LEVEL_K
        exponent = (self.level + (1 << (LEVEL_FRAC - 1))) >> LEVEL_FRAC
        norm = max(exponent - NORM_C, 0)
        d1 = (sat(rnd(d_re, norm), DET_PRE_W), sat(rnd(d_im, norm), DET_PRE_W))

        # residual Doppler removal
        e_re, e_im = cmul(d1[0], d1[1], p2[0], p2[1])
        d2 = (check(rnd(e_re, 14), D2_W, "d2"), check(rnd(e_im, 14), D2_W, "d2"))

        # soft limiter, same shift on both rails
        limit = max(max(abs(d2[0]), abs(d2[1])).bit_length() - SOFT_BITS, 0)
        return Soft(symbol.j, symbol.stamp, sym(rnd(d2[0], limit), SOFT_MAX),
                    sym(rnd(d2[1], limit), SOFT_MAX), symbol.present, d2, phi)


def run(symbols):
    detector = Detector()
    return [detector.step(symbol) for symbol in symbols]
