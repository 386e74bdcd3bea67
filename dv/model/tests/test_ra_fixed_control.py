import numpy as np
import pytest

from rdm_model import tx
from rdm_model.fixed.vectors import coefficient_banks
from rdm_model.ra import air, traffic
from rdm_model.ra.fixed import admit, chain, config, seq, timeline
from rdm_model.ra.fixed.config import replace


def set_of(**overrides):
    base = dict(enable=1, rate=2, bank=0, quota=8, num_slots=4, slot_len=64, guard=4, i_max=2,
                rows=8, cols=5, replicas=2, seg=7, sync_len=16, det_thr=200, shift=2,
                sync=config.sync_word(air.STANDARD_SYNC[:16]))
    base.update(overrides)
    return config.CarrierSet(**base)


# ADMISSION

def test_bound_examples_of_the_specification():
    largest = set_of(num_slots=16, slot_len=128, rows=14, cols=8, i_max=8, guard=0)
    assert admit.bound(largest, 4) == 10944512
    assert admit.period(largest) == 13107200
    smallest = set_of(num_slots=2, slot_len=64, rows=3, cols=6, i_max=1)
    assert admit.bound(smallest, 4) == 156192
    assert admit.period(smallest) == 819200


@pytest.mark.parametrize("carriers, slot_len, block, i_max, rate, spacing", [
    (4, 128, 112, 8, 2, 84), (4, 64, 40, 8, 2, 153), (4, 48, 30, 4, 2, 100),
    (4, 128, 112, 8, 0, 21), (1, 128, 112, 8, 2, 21), (1, 48, 18, 8, 2, 33)])
def test_minimum_spacing_table(carriers, slot_len, block, i_max, rate, spacing):
    rows = 14 if block == 112 else {40: 8, 30: 5, 18: 3}[block]
    cfg = set_of(slot_len=slot_len, rows=rows, cols=block // rows, i_max=i_max, rate=rate,
                 guard=0)
    assert admit.sic_spacing(cfg, carriers) == spacing


def test_w4_transition_is_refused_by_the_active_bound():
    control = admit.Control("large")
    control.car[0].shadow = set_of(num_slots=16, slot_len=128, rows=14, cols=8, i_max=8, guard=0)
    assert control.command(0, True, False) is None
    control.apply(0)
    control.drained(0)
    control.car[0].shadow = set_of(num_slots=2, slot_len=64, rows=3, cols=6, i_max=1)
    assert control.refusal(0, True, False) == admit.ACTIVE_BOUND
    assert control.refusal(0, False, True) is None


def test_each_geometry_rule_refuses_alone():
    control = admit.Control("small")
    cases = [(dict(rate=3), admit.RATE), (dict(bank=2), admit.BANK), (dict(num_slots=1), admit.SLOTS),
             (dict(slot_len=47), admit.SLOT_LEN), (dict(guard=9), admit.GUARD),
             (dict(sync_len=15), admit.SYNC_LEN), (dict(rows=17), admit.ROWS),
             (dict(cols=0), admit.COLS), (dict(rows=1, cols=17), admit.COLS),
             (dict(rows=17, cols=1), admit.ROWS), (dict(rows=3, cols=5), admit.BLOCK),
             (dict(rows=8, cols=6), admit.FIT), (dict(replicas=3), admit.REPLICAS),
             (dict(i_max=9), admit.I_MAX), (dict(seg=2), admit.SEG), (dict(quota=0), admit.QUOTA),
             (dict(quota=33), admit.POOL)]
    for overrides, reason in cases:
        control.car[0].shadow = set_of(**overrides)
        assert control.refusal(0, True, False) == reason, overrides
    control.car[0].shadow = set_of(quota=32)
    assert control.refusal(0, True, False) is None
    control.car[0].shadow = set_of(enable=0, rate=3)
    assert control.refusal(0, True, False) is None


def test_largest_i_max_of_the_worst_load():
    cfg = set_of(num_slots=2, slot_len=128, rows=14, cols=8, guard=0, sync_len=16)
    assert admit.largest_i_max(cfg, 4) == 8
    cfg = set_of(num_slots=2, slot_len=48, rows=3, cols=6, guard=0)
    assert admit.largest_i_max(cfg, 4) == 4


# TIMELINE

def lone_stream(fmt, marks, frames, rng, lead):
    stream = traffic.CarrierStream(fmt, tx.word_from_frequency(20000.0), -24.0,
                                   [None if f is None else traffic.FrameDraw(fmt, f) for f in frames], lead)
    length = marks[-1] + 40000
    samples, _ = traffic.synthesize_input([stream], marks, length, rng, ebn0_db=20.0)
    return np.stack([samples.real, samples.imag], axis=1).astype(np.int64)


@pytest.fixture(scope="module")
def stream():
    rng = np.random.default_rng(5)
    fmt = air.FrameFormat(symbol_rate=9600, num_slots=2, slot_length=64, guard=4, rows=8, cols=5,
                          replicas=1, sync=air.STANDARD_SYNC[:16])
    lead = (-(14 + 4 * 63)) % 16
    offset = 14 + 4 * 63 + lead
    period = 2 * 64 * 64 + 1024
    marks = [1024 + j * period for j in range(4)]
    bursts = [None] + [[traffic.make_burst(fmt, rng, (j % 2,))] for j in range(3)]
    samples = lone_stream(fmt, marks, bursts, rng, lead)
    cfg = config.from_format(fmt, freq=tx.word_from_frequency(20000.0) & 0xFFFFFFFF, offset=offset,
                             shift=2, det_thr=200, i_max=2)
    return samples, marks, cfg, period


def test_one_commit_matches_the_chain_model(stream):
    samples, marks, cfg, _ = stream
    banks = coefficient_banks()
    taps = {0: banks[2]}
    result = chain.run_carrier(samples, marks, 0, cfg, taps)
    line = timeline.run(samples, marks, 0, [timeline.HostEvent(0, cfg)], taps)
    assert [f.status for f in line.frames] == [f.status for f in result.frames]
    assert line.packets() == result.packets
    assert timeline.counters(line) == result.counters()


def test_sic_only_commit_loses_no_frame_and_retune_drops_one(stream):
    samples, marks, cfg, period = stream
    taps = {0: coefficient_banks()[2], 1: coefficient_banks()[2]}
    gap = marks[1] + cfg.offset - 256
    quiet = replace(cfg, i_max=3, det_thr=210)
    line = timeline.run(samples, marks, 0, [timeline.HostEvent(0, cfg), timeline.HostEvent(gap, quiet)],
                        taps)
    assert [f.status for f in line.frames] == [seq.RETUNE, seq.DONE, seq.DONE, seq.DONE]
    assert line.frames[1].cfg == quiet and line.frames[0].cfg == cfg

    moved = replace(cfg, bank=1)
    line = timeline.run(samples, marks, 0, [timeline.HostEvent(0, cfg), timeline.HostEvent(gap, moved)],
                        taps)
    assert [f.status for f in line.frames] == [seq.RETUNE, seq.RETUNE, seq.DONE, seq.DONE]


def test_commit_inside_a_frame_waits_for_its_end(stream):
    samples, marks, cfg, _ = stream
    taps = {0: coefficient_banks()[2], 1: coefficient_banks()[2]}
    inside = marks[1] + cfg.offset + 2000
    quiet = replace(cfg, det_thr=220)
    line = timeline.run(samples, marks, 0, [timeline.HostEvent(0, cfg), timeline.HostEvent(inside, quiet)],
                        taps)
    assert line.frames[1].cfg == cfg and line.frames[2].cfg == quiet


def test_retune_inside_a_frame_injects_128_samples_after_its_end(stream):
    samples, marks, cfg, _ = stream
    taps = {0: coefficient_banks()[2], 1: coefficient_banks()[2]}
    moved = replace(cfg, bank=1, freq=(cfg.freq + 0x01000000) & 0xFFFFFFFF)
    inside = marks[1] + cfg.offset + 2000
    line = timeline.run(samples, marks, 0, [timeline.HostEvent(0, cfg),
                                            timeline.HostEvent(inside, moved)], taps)
    end = line.ends[line.frames[1].number]
    assert line.injections[1][0] == end + timeline.INJECTION_DELAY
    assert line.applies[1][0] == end + 1
    assert [f.status for f in line.frames] == [seq.RETUNE, seq.DONE, seq.RETUNE, seq.DONE]
    assert line.frames[1].cfg == cfg and line.frames[3].cfg == moved

    # the same result with the commit placed at the injection sample
    later = timeline.run(samples, marks, 0, [timeline.HostEvent(0, cfg),
                                             timeline.HostEvent(end + timeline.INJECTION_DELAY,
                                                                moved)], taps)
    assert later.injections == line.injections
    assert later.packets() == line.packets()


def test_injection_edges_at_the_end_of_a_frame(stream):
    samples, marks, cfg, _ = stream
    taps = {0: coefficient_banks()[2], 1: coefficient_banks()[2]}
    moved = replace(cfg, bank=1)
    first = timeline.run(samples, marks, 0, [timeline.HostEvent(0, cfg)], taps)
    end = first.ends[first.frames[1].number]

    # before the last sample: the commit waits for the frame
    line = timeline.run(samples, marks, 0, [timeline.HostEvent(0, cfg),
                                            timeline.HostEvent(end, moved)], taps)
    assert line.injections[1][0] == end + timeline.INJECTION_DELAY

    # after the last sample, within the collector's delay: not stated
    for sample in (end + 1, end + timeline.MARGIN - 1):
        with pytest.raises(timeline.TimelineError):
            timeline.run(samples, marks, 0, [timeline.HostEvent(0, cfg),
                                             timeline.HostEvent(sample, moved)], taps)

    # past it: the first sample after the apply
    sample = end + timeline.MARGIN
    line = timeline.run(samples, marks, 0, [timeline.HostEvent(0, cfg),
                                            timeline.HostEvent(sample, moved)], taps)
    assert line.injections[1][0] == sample


def test_event_just_after_a_frame_start_is_not_stated(stream):
    samples, marks, cfg, _ = stream
    taps = {0: coefficient_banks()[2], 1: coefficient_banks()[2]}
    first = timeline.run(samples, marks, 0, [timeline.HostEvent(0, cfg)], taps)
    start = first.frames[1].first_stamp
    with pytest.raises(timeline.TimelineError):
        timeline.run(samples, marks, 0, [timeline.HostEvent(0, cfg),
                                         timeline.HostEvent(start + 1, replace(cfg, bank=1))], taps)


def test_flush_in_pending_injects_at_the_flush(stream):
    samples, marks, cfg, _ = stream
    taps = {0: coefficient_banks()[2], 1: coefficient_banks()[2]}
    moved = replace(cfg, bank=1)
    inside = marks[1] + cfg.offset + 2000
    flush = inside + 1001
    line = timeline.run(samples, marks, 0, [timeline.HostEvent(0, cfg),
                                            timeline.HostEvent(inside, moved),
                                            timeline.HostEvent(flush, moved, flush=True)], taps)
    assert line.injections[1] == (flush, timeline.chan_fields(moved), 1)
    assert len(line.injections) == 2
    assert [f.status for f in line.frames] == [seq.RETUNE, seq.CUT, seq.RETUNE, seq.DONE]


def test_flush_while_a_marker_is_due_injects_after_it(stream):
    samples, marks, cfg, _ = stream
    taps = {0: coefficient_banks()[2], 1: coefficient_banks()[2]}
    moved = replace(cfg, bank=1)
    flushed = replace(cfg, freq=(cfg.freq + 0x01000000) & 0xFFFFFFFF)
    inside = marks[1] + cfg.offset + 2000
    first = timeline.run(samples, marks, 0, [timeline.HostEvent(0, cfg)], taps)
    due = first.ends[first.frames[1].number] + timeline.INJECTION_DELAY
    commit = [timeline.HostEvent(0, cfg), timeline.HostEvent(inside, moved)]

    for sample in (due - 40, due, due + 1):
        line = timeline.run(samples, marks, 0,
                            commit + [timeline.HostEvent(sample, flushed, flush=True)], taps)
        assert [m[0] for m in line.injections[1:]] == [due, due + 1]
        assert line.injections[2][1] == timeline.chan_fields(flushed)
        assert [f.status for f in line.frames] == [seq.RETUNE, seq.DONE, seq.RETUNE, seq.DONE]
        assert line.frames[3].cfg == flushed

    # a commit is refused while the marker is due
    with pytest.raises(timeline.TimelineError):
        timeline.run(samples, marks, 0, commit + [timeline.HostEvent(due, flushed)], taps)


def test_flush_cuts_the_frame_in_collection_and_offers_every_step(stream):
    samples, marks, cfg, period = stream
    taps = {0: coefficient_banks()[2]}
    inside = marks[2] + cfg.offset + 2000
    line = timeline.run(samples, marks, 0, [timeline.HostEvent(0, cfg),
                                            timeline.HostEvent(inside, cfg, flush=True,
                                                               sic_window=period)], taps)
    assert [f.status for f in line.frames] == [seq.RETUNE, seq.DONE, seq.CUT, seq.DONE]
    assert len(line.uncertain) == 1
    options = line.uncertain[0].options
    assert options[0].status == seq.FLUSHED and options[0].passes == 0 and not options[0].items
    assert options[-1].status != seq.FLUSHED
    assert options[-2].status == seq.FLUSHED and options[-2].items == options[-1].items
    packets = [len(line.packets((k,))) for k in range(len(options))]
    assert packets == sorted(packets)


def test_disable_holds_the_frame_number_at_zero(stream):
    samples, marks, cfg, period = stream
    taps = {0: coefficient_banks()[2]}
    gap = marks[1] + cfg.offset - 256
    again = marks[2] - 512
    line = timeline.run(samples, marks, 0, [timeline.HostEvent(0, cfg),
                                            timeline.HostEvent(gap, replace(cfg, enable=0)),
                                            timeline.HostEvent(again, cfg)], taps)
    assert [(f.number, f.status) for f in line.frames] == [(0, seq.RETUNE), (0, seq.RETUNE), (1, seq.DONE)]
