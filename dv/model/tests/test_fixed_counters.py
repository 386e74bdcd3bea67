import pytest

from rdm_model.fixed import counters

from rdm_model.fixed.channel_rx import Result
from rdm_model.fixed.counters import (BURST_COUNT, DROP_COUNT, FADE_ONSETS, FALSE_ALARMS,
                                      Counters)
from rdm_model.fixed.frm import LOST, NO_POSTAMBLE, NORMAL, TRUNCATED


def result_of(bursts, onsets=()):
    """bursts: (open stamp, close stamp, cause)."""
    result = Result()
    for first, last, cause in bursts:
        result.open_stamps.append(first)
        result.close_stamps.append(last)
        result.causes.append(cause)
        result.bursts.append([])
    result.onset_stamps = list(onsets)
    return result


BURSTS = [(100, 1000, NORMAL), (3000, 4000, NO_POSTAMBLE), (6000, 7000, LOST),
          (9000, 9500, TRUNCATED), (12000, 13000, NORMAL)]
ONSETS = [3500, 6100, 6400]


def test_counts_follow_the_model_events():
    model = Counters()
    result = result_of(BURSTS, ONSETS)
    model.add_channel(2, result)
    assert model.value((2, BURST_COUNT), 20000) == len(result.bursts) == 5
    assert model.value((2, FALSE_ALARMS), 20000) == result.false_alarms == 2
    assert model.value((2, FADE_ONSETS), 20000) == result.fade_onsets == 3
    assert model.value((2, BURST_COUNT), 5000) == 2
    assert model.value((2, FADE_ONSETS), 5000) == 1
    assert model.value((None, DROP_COUNT), 20000) == 0
    assert model.channels() == [2]


def test_clear_counts_from_its_sample_and_reset_clears_all():
    model = Counters()
    model.add_channel(0, result_of(BURSTS, ONSETS))
    assert model.value((0, BURST_COUNT), 5000) == 2
    model.clear((0, BURST_COUNT), 5000)
    assert model.value((0, BURST_COUNT), 5000) == 0
    assert model.value((0, BURST_COUNT), 10000) == 2
    assert model.value((0, FALSE_ALARMS), 10000) == 2
    model.reset(11000)
    assert model.value((0, FALSE_ALARMS), 11000) == 0
    assert model.value((0, BURST_COUNT), 20000) == 1


def test_dropped_bursts_leave_burst_count_for_drop_count():
    model = Counters()
    model.add_channel(1, result_of(BURSTS[:3]), dropped={1, 2})
    model.add_channel(4, result_of([(500, 800, NORMAL), (2000, 2600, NORMAL)]), dropped={0})
    assert model.value((1, BURST_COUNT), 20000) == 1
    assert model.value((4, BURST_COUNT), 20000) == 1
    assert model.value((1, FALSE_ALARMS), 20000) == 2
    assert model.value((None, DROP_COUNT), 20000) == 3
    assert model.value((None, DROP_COUNT), 5000) == 2


def test_quiet_needs_no_open_burst_and_no_recent_event():
    model = Counters()
    model.add_channel(0, result_of(BURSTS, ONSETS))
    assert not model.quiet(500, 100)          # inside a burst
    assert not model.quiet(1050, 100)         # just after a close
    assert model.quiet(1200, 100)
    assert model.quiet(2999, 100)
    assert not model.quiet(3000, 100)


def test_reset_cuts_a_run_and_shifts_the_next_one():
    model = Counters()
    model.add_channel(3, result_of(BURSTS, ONSETS), cut=6200)
    model.add_burst(6000, 6200)
    model.reset(6200)
    model.add_channel(3, result_of([(1000, 2000, NORMAL)], [1500]), shift=6200)
    assert model.value((3, FADE_ONSETS), 6200) == 0
    assert model.value((3, BURST_COUNT), 9000) == 1
    assert model.value((3, FADE_ONSETS), 9000) == 1
    assert model.value((3, FALSE_ALARMS), 9000) == 0
    assert not model.quiet(6100, 10)
    assert model.quiet(6300, 10)


def test_a_run_that_ends_in_a_burst_is_refused_without_a_cut():
    result = result_of(BURSTS)
    result.open_at_end = True
    with pytest.raises(ValueError):
        Counters().add_channel(0, result)


def test_stalled_sink_drops_at_open_and_at_a_word():
    short = result_of([(100, 200, NORMAL), (300, 400, NORMAL), (500, 600, NORMAL),
                       (700, 800, NORMAL)])
    short.bursts = [[0] * 5, [0] * 16, [0] * 5, [0] * 5]
    assert counters.stalled_drops({0: short}, {0: 2}, 1000) == {0: {2, 3}}
    long_ = result_of([(100, 200, NORMAL), (300, 400, NORMAL), (500, 600, NORMAL),
                       (700, 800, NORMAL)])
    long_.bursts = [[0] * 17, [0] * 17, [0] * 5, [0] * 5]
    assert counters.stalled_drops({1: long_}, {1: 3}, 1000) == {1: {1, 3}}
    assert counters.stalled_drops({1: long_}, {1: 3}, 650) == {1: {1}}
    with pytest.raises(ValueError):
        counters.stalled_drops({1: long_}, {1: 3}, 750)


def test_output_queue_frees_the_pages_of_the_oldest_bursts():
    short = result_of([(100, 200, NORMAL), (300, 400, NORMAL), (500, 600, NORMAL)])
    short.bursts = [[0] * 2] * 3
    long_ = result_of([(150, 700, NORMAL), (750, 900, NORMAL)])
    long_.bursts = [[0] * 17] * 2
    # the short bursts close first and leave whole, so only the long channel drops
    assert counters.stalled_drops({0: short, 1: long_}, {0: 2, 1: 3}, 1000, 8) == \
        {0: set(), 1: {1}}
    # the long burst closes first and fills the queue with words of its first page
    long_.open_stamps, long_.close_stamps = [20, 250], [90, 450]
    assert counters.stalled_drops({0: short, 1: long_}, {0: 2, 1: 3}, 1000, 8) == \
        {0: {2}, 1: {1}}
