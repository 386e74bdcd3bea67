from rdm_model.fixed import pwr


def test_leaky_average_and_level():
    radiometer = pwr.Radiometer(det_thr=1000, fade_thr=100)
    present, level = radiometer.step(40, 30)          # s = 2500
    assert radiometer.p == 2500 >> 4 and (present, level) == (0, 7)
    for _ in range(400):
        radiometer.step(40, 30)
    # the floor shift leaves the average short of s by up to 15
    assert 2500 - 15 <= radiometer.p <= 2500
    assert radiometer.present == 1


def test_hysteresis():
    radiometer = pwr.Radiometer(det_thr=1000, fade_thr=100)
    seen = [radiometer.step(40, 0)[0] for _ in range(200)]   # s = 1600
    assert seen[0] == 0 and seen[-1] == 1
    rise = seen.index(1)
    assert radiometer.p > 1000
    # between the thresholds the state holds
    quiet = [radiometer.step(20, 0)[0] for _ in range(300)]   # s = 400
    assert all(quiet)
    falling = [radiometer.step(0, 0)[0] for _ in range(200)]
    fall = falling.index(0)
    assert fall > 0 and rise > 0


def test_zero_power_level():
    radiometer = pwr.Radiometer(0, 0)
    assert radiometer.step(0, 0) == (0, 0)
    # s = 1 leaves p at zero, so a zero threshold still needs p > 0
    assert radiometer.step(1, 0) == (0, 0)
    assert radiometer.step(4, 0) == (1, 0)
    present, level = radiometer.step(-32768, -32768)
    assert present == 1 and level == 27


def test_full_scale_fits():
    radiometer = pwr.Radiometer(0, 0)
    for _ in range(500):
        radiometer.step(-32768, -32768)
    assert radiometer.p < 1 << 32
    assert radiometer.step(-32768, -32768)[1] == 30
