from types import SimpleNamespace

import numpy as np
import pytest

import cb_arith as arith
from cb_arith import LayerParams
from cb_model import (ADDR_CLASS_THR, ADDR_COMMIT, ADDR_CTRL, ADDR_HIT_LATENCY, ADDR_L1_CFG,
                      ADDR_L1_THR, ADDR_L2_CFG, ADDR_L2_THR, ADDR_MASK_CFG, ADDR_RELEASE_DELAY,
                      ADDR_RELEASE_STEPS, ADDR_RO_CFG, ADDR_RO_THR, ADDR_SHED_INPUTS,
                      ADDR_SHED_SPIKES1, ADDR_SHED_SPIKES2,
                      ADDR_STEP_BUDGET, ADDR_STEP_PERIOD, ADDR_TBL_CMD, ADDR_STUCK_STATUS,
                      ADDR_TBL_DATA, ADDR_TBL_INDEX, ADDR_TRIG_LATENCY, ADDR_WIN_LENGTH,
                      CLEARS, COUNTER_BASE, COUNTERS, INIT_CYCLES, IRQ_WIN_REFUSED, SETTINGS,
                      SHADOWS, Engine, Stimulus,
                      effective_latency, main, min_release_delay, run_engine)
from cb_stim import StimWriter, hit_word

START = 130  # first cycle after the init window, with margin
PERIOD = 72  # shortest step period


# ==========================================================================
# HELPERS
# ==========================================================================
def channel_word(input_index, pedestal=0, threshold=0, enable=True):
    return pedestal | threshold << 8 | input_index << 16 | 1 << 24 | int(enable) << 25


def configure(stim, frame=(4, PERIOD, 10, 400), channels=16, extra=(), cycle=START):
    """Identity pooling map, open channels and a committed window frame."""
    for channel in range(channels):
        cycle = stim.writes(cycle, [(ADDR_TBL_INDEX, channel),
                                    (ADDR_TBL_DATA, channel_word(channel)), (ADDR_TBL_CMD, 1)])
    length, period, latency, delay = frame
    # The default shed caps need a step period above 82 cycles
    caps = [(ADDR_SHED_INPUTS, 8), (ADDR_SHED_SPIKES1, 4), (ADDR_SHED_SPIKES2, 2)]
    cycle = stim.writes(cycle, caps + list(extra) + [
        (ADDR_WIN_LENGTH, length), (ADDR_STEP_PERIOD, period), (ADDR_HIT_LATENCY, latency),
        (ADDR_RELEASE_DELAY, delay), (ADDR_COMMIT, 1), (ADDR_CTRL, 0)])
    return cycle + 10


def run(stim, end, small=True):
    engine = Engine(arith.SMALL if small else arith.FULL, Stimulus(text=stim.text(end)))
    engine.run()
    lines = engine.expect_lines()
    result = {"steps": [], "records": [], "triggers": [], "counters": {}}
    for line in lines:
        fields = line.split()
        if fields[0] == "STEP":
            result["steps"].append([int(value) for value in fields[1:]])
        elif fields[0] == "REC":
            result["records"].append(int(fields[2], 16))
        elif fields[0] == "TRIG":
            result["triggers"].append(int(fields[1]))
        elif fields[0] == "CNT":
            result["counters"][fields[1]] = int(fields[2])
    result["lines"] = lines
    assert not engine.apb_mismatch
    return engine, result


def conserved(counters):
    ended = sum(counters[name] for name in ("REJ_PARITY", "REJ_RANGE", "REJ_TIMESTAMP",
                                            "REJ_DUPLICATE", "REJ_THRESHOLD", "MASKED", "BINNED",
                                            "SHED"))
    return counters["ACCEPTED"] == ended


def record_field(word, lsb, width):
    return word >> lsb & ((1 << width) - 1)


# ==========================================================================
# ARITHMETIC
# ==========================================================================
def test_convergent_rounding_ties():
    values = [2, 6, 10, -2, -6, -10, 3, 5, -3, -5]
    expected = [0, 2, 2, 0, -2, -2, 1, 1, -1, -1]
    assert list(arith.round_shift(values, 2)) == expected


def test_layer1_contribution():
    assert int(arith.l1_contribution(-128, 255)) == -8160
    assert int(arith.l1_contribution(1, 2)) == 0
    assert int(arith.l1_contribution(3, 2)) == 2
    assert int(arith.l1_contribution(127, 255)) == 8096  # 32385 / 4 = 8096.25
    assert int(arith.l1_contribution(-1, 2)) == 0
    assert int(arith.l1_contribution(-3, 2)) == -2


def test_decay_rounding():
    assert list(arith.decay([3, 1, -1, -3], 128)) == [2, 0, 0, -2]
    assert int(arith.decay(32767, 255)) == 32639
    assert int(arith.decay(-32768, 255)) == -32640


def test_saturation_never_wraps():
    params = LayerParams(2, thr=32767, if_mode=True)
    v, spikes, stored = arith.fire(np.array([32000, -32000]), np.array([10000, -10000]), params,
                                   False)
    assert list(v) == [32767, -32768]
    assert list(spikes) == [True, False]
    assert list(stored) == [0, -32768]


@pytest.mark.parametrize("threshold,after", [(1, 32766), (32767, 0)])
def test_subtract_reset_saturated(threshold, after):
    params = LayerParams(1, thr=threshold, if_mode=True)
    v, spikes, stored = arith.fire(np.array([32767]), np.array([5000]), params, False)
    assert int(v[0]) == 32767 and bool(spikes[0])
    assert int(stored[0]) == after
    decayed = LayerParams(1, thr=threshold, decay_value=0xC0)
    _, _, stored = arith.fire(np.array([32767]), np.array([5000]), decayed, False)
    assert int(stored[0]) == int(arith.round_shift(after * 0xC0, 8))
    _, _, stored = arith.fire(np.array([32767]), np.array([5000]), decayed, True)
    assert int(stored[0]) == 0


def test_zero_reset():
    params = LayerParams(2, thr=100, reset_zero=True, if_mode=True)
    _, spikes, stored = arith.fire(np.array([0, 0]), np.array([100, 99]), params, False)
    assert list(spikes) == [True, False]
    assert list(stored) == [0, 99]


# ==========================================================================
# DECISION RULES AND TRIGGER
# ==========================================================================
def test_argmax_ties_lowest():
    assert arith.decide(arith.RULE_ARGMAX, [5, 7, 7, 1], 0, True, 3) == (True, 1, False)
    assert arith.decide(arith.RULE_ARGMAX, [5, 7, 7, 1], 0, False, 2) is None


def test_first_to_threshold():
    assert arith.decide(arith.RULE_FIRST, [9, 8, 9], 8, False, 0) == (True, 0, False)
    assert arith.decide(arith.RULE_FIRST, [1, 8, 2], 8, False, 0) == (True, 1, False)
    assert arith.decide(arith.RULE_FIRST, [1, 7, 2], 8, False, 0) is None
    assert arith.decide(arith.RULE_FIRST, [1, 7, 2], 8, True, 0) == (False, 0, False)


def test_threshold_then_argmax():
    assert arith.decide(arith.RULE_THR_ARGMAX, [3, 3, 1], 4, True, 0) == (False, 0, False)
    assert arith.decide(arith.RULE_THR_ARGMAX, [3, 3, 1], 3, True, 0) == (True, 0, False)
    assert arith.decide(arith.RULE_THR_ARGMAX, [3, 3, 1], 3, False, 0) is None


def test_binary_logit_saturates():
    assert arith.decide(arith.RULE_LOGIT, [-32768, 32767], 0, True, 0) == (True, 32767, True)
    assert arith.decide(arith.RULE_LOGIT, [100, -50, 900], 0, True, 0) == (True, -150, True)


def test_trigger_criterion():
    assert arith.trigger_wanted(True, 3, False, 0x0008, 0)
    assert not arith.trigger_wanted(True, 3, False, 0xFFF7, 0)
    assert not arith.trigger_wanted(False, 0, False, 0xFFFF, 0)
    assert arith.trigger_wanted(True, -5, True, 0, -5)
    assert not arith.trigger_wanted(True, -6, True, 0xFFFF, -5)


def test_trigger_issue_formula():
    assert arith.trigger_issue(100, 90, 0, 10) == (100, False)
    assert arith.trigger_issue(100, 105, 0, 10) == (105, True)
    assert arith.trigger_issue(100, 90, 110, 10) == (111, True)
    assert arith.trigger_issue(100, 90, 99, 10) == (100, False)
    assert arith.trigger_issue(80, 90, 0, 0) == (90, False)
    assert arith.trigger_issue(80, 90, 95, 0) == (96, False)


# ==========================================================================
# INGEST, SEALS AND CONDITIONER
# ==========================================================================
def test_seal_and_late_rules():
    stim = StimWriter()
    t0 = configure(stim)
    stim.window_start(t0, 1)
    end_0 = t0 + PERIOD
    expected_timestamp = 0
    hits = [
        (t0, 0, hit_word(1, 0, 0, 40), "ts"),  # window not visible in its start cycle
        (t0 + 1, 0, hit_word(1, 0, 0, 40), "ok"),
        (end_0 - 1, 0, hit_word(1, 1, 1, 40), "ts"),  # step 1 not started
        (end_0, 0, hit_word(1, 1, 1, 40), "ok"),  # seals step 0 on port 0
        (end_0 + 1, 0, hit_word(1, 2, 0, 40), "ts"),  # older than the open step
        (end_0 + 9, 1, hit_word(1, 8, 0, 40), "ok"),  # one cycle before the timer seal
        (end_0 + 10, 1, hit_word(1, 9, 0, 40), "ts"),  # timer seal of step 0
        (end_0 + 11, 1, hit_word(5, 9, 1, 40), "ts"),  # tag never opened
        (end_0 + 12, 0, hit_word(1, 8, 1, 40), "range"),
        (end_0 + 13, 0, hit_word(1, 3, 1, 40, bad_parity=True), "parity"),
        (end_0 + 14, 0, hit_word(1, 4, 1, 50), "ok"),
        (end_0 + 15, 0, hit_word(1, 4, 1, 50), "dup"),
        (end_0 + 16, 0, hit_word(1, 4, 1, 51), "ok"),
        (t0 + 3 * PERIOD, 1, hit_word(1, 10, 3, 40), "ok"),
        (t0 + 3 * PERIOD + 1, 1, hit_word(1, 11, 4, 40), "ts"),  # past the last step
    ]
    for cycle, port, word, _ in hits:
        stim.hit(cycle, port, word)
    _, result = run(stim, t0 + 2000)
    counters = result["counters"]
    outcomes = [outcome for *_, outcome in hits]
    assert counters["ACCEPTED"] == len(hits)
    assert counters["REJ_TIMESTAMP"] == outcomes.count("ts")
    assert counters["REJ_RANGE"] == 1
    assert counters["REJ_PARITY"] == 1
    assert counters["REJ_DUPLICATE"] == 1
    assert counters["BINNED"] == outcomes.count("ok")
    assert conserved(counters)


def test_pileup_threshold_and_pooling():
    stim = StimWriter()
    cycle = START
    entries = {0: channel_word(3, pedestal=20, threshold=10), 8: channel_word(3),
               1: channel_word(4)}
    for channel, word in entries.items():
        cycle = stim.writes(cycle, [(ADDR_TBL_INDEX, channel), (ADDR_TBL_DATA, word),
                                    (ADDR_TBL_CMD, 1)])
    cycle = stim.writes(cycle, [(ADDR_SHED_INPUTS, 8), (ADDR_SHED_SPIKES1, 4),
                                (ADDR_SHED_SPIKES2, 2), (ADDR_WIN_LENGTH, 1),
                                (ADDR_STEP_PERIOD, PERIOD), (ADDR_HIT_LATENCY, 10),
                                (ADDR_RELEASE_DELAY, 400), (ADDR_COMMIT, 1), (ADDR_CTRL, 0)])
    t0 = cycle + 5
    stim.window_start(t0, 2)
    amps = [(0, 15), (0, 30), (0, 31), (8, 200), (8, 100), (1, 220), (1, 210)]
    for k, (channel, amp) in enumerate(amps):
        stim.hit(t0 + 2 + k, channel // 8, hit_word(2, channel, 0, amp))
    engine, result = run(stim, t0 + 2000)
    inputs, values, counts = engine.steps[0].events
    # input 4: 220 + 210 saturates; input 3: 11 + min(255, 300)
    assert list(inputs) == [3, 4] and list(values) == [255, 255] and list(counts) == [3, 2]
    assert result["counters"]["REJ_THRESHOLD"] == 2
    # Channel 0 keeps one survivor, so only channels 1 and 8 pile up
    assert [line for line in result["lines"] if line.startswith("PILEUP")] == [
        "PILEUP 0 1 2 430 %d %d" % (t0 + 7, t0 + 8), "PILEUP 0 8 2 300 %d %d" % (t0 + 5, t0 + 6)]
    assert conserved(result["counters"])


def test_layer1_membrane_value():
    stim = StimWriter()
    # weight 1.0 (0x10) on core 0 lane 0 from input 3
    cycle = stim.writes(START, [(ADDR_TBL_INDEX, 1 << 16 | 3), (ADDR_TBL_DATA, 0x10),
                                (ADDR_TBL_CMD, 1)])
    cycle = configure(stim, frame=(2, PERIOD, 10, 400), cycle=cycle)
    stim.window_start(cycle, 0)
    stim.hit(cycle + 3, 0, hit_word(0, 3, 0, 255))
    _, result = run(stim, cycle + 3000)
    mem_line = next(line for line in result["lines"] if line.startswith("MEM 0 L1"))
    assert mem_line.split()[3] == "%04x" % 765  # round(16 * 255 / 4) = 1020, decayed by 0.75
    last_line = next(line for line in result["lines"] if line.startswith("MEM 1 L1"))
    assert set(last_line.split()[3:]) == {"0000"}


def test_stuck_channel_masked():
    stim = StimWriter()
    t0 = configure(stim, frame=(8, PERIOD, 10, 400),
                   extra=[(ADDR_MASK_CFG, 100 | 8 << 8 | 3 << 16)])
    stim.window_start(t0, 0)
    for step in range(8):
        stim.hit(t0 + step * PERIOD + 5, 0, hit_word(0, 2, step, 77))
    _, result = run(stim, t0 + 4000)
    counters = result["counters"]
    assert counters["STUCK_EVENTS"] == 1
    assert counters["MASKED"] == 5  # steps 3 to 7 see the mask set at the seal of step 2
    assert conserved(counters)


def test_auto_mask_onset():
    stim = StimWriter()
    t0 = configure(stim, frame=(10, PERIOD, 10, 400),
                   extra=[(ADDR_MASK_CFG, 4 | 1 << 8 | 32 << 16)])
    stim.window_start(t0, 0)
    for step in range(10):
        stim.hit(t0 + step * PERIOD + 5, 0, hit_word(0, 5, step, 60 + step))
    _, result = run(stim, t0 + 5000)
    assert result["counters"]["MASKED"] == 6  # count reaches 4 at the seal of step 3
    record = result["records"][0]
    assert record_field(record, 36, 12) == 6


def test_mask_on_zero_disables_auto_mask():
    stim = StimWriter()
    t0 = configure(stim, frame=(10, PERIOD, 10, 400), extra=[(ADDR_MASK_CFG, 32 << 16)])
    stim.window_start(t0, 0)
    for step in range(10):
        stim.hit(t0 + step * PERIOD + 5, 0, hit_word(0, 5, step, 60 + step))
    engine, result = run(stim, t0 + 5000)
    assert result["counters"]["MASKED"] == 0 and result["counters"]["BINNED"] == 10
    assert not any(port.auto_mask.any() for port in engine.ports)


def test_stuck_steps_zero_disables_stuck_detection():
    stim = StimWriter()
    t0 = configure(stim, frame=(8, PERIOD, 10, 400), extra=[(ADDR_MASK_CFG, 100 | 8 << 8)])
    stim.window_start(t0, 0)
    for step in range(8):
        stim.hit(t0 + step * PERIOD + 5, 0, hit_word(0, 2, step, 77))
    _, result = run(stim, t0 + 4000)
    counters = result["counters"]
    assert counters["STUCK_EVENTS"] == 0 and counters["MASKED"] == 0
    assert counters["BINNED"] == 8


def clear_burst(stim, busy_before):
    """Port 0 of the small size in one window of 20 steps at P = 72 and HIT_LATENCY 1023. Hits
    of steps 11 to 15 on channels 1 and 5 arrive late, two cycles apart, with one stuck clear
    between every two seals (channels 2, 3, 4, then 1, then 5), and on time from step 16. With
    busy_before, every channel has a hit in step 0 and port 0 is silent until the burst. Without
    it, channel 7 has a hit in each of steps 0 to 10."""
    t0 = configure(stim, frame=(20, PERIOD, 1023, 1500),
                   extra=[(ADDR_MASK_CFG, 48 | 8 << 8 | 2 << 16)])
    stim.window_start(t0, 0)
    if busy_before:
        for channel in range(8):
            stim.hit(t0 + 2 + channel, 0, hit_word(0, channel, 0, 30 + channel))
    else:
        for step in range(11):
            stim.hit(t0 + step * PERIOD + 5, 0, hit_word(0, 7, step, 30 + step))
    burst = t0 + 1072
    for k in range(5):
        stim.hit(burst + 2 * k, 0, hit_word(0, 1, 11 + k, 90))
        stim.hit(burst + 2 * k + 1, 0, hit_word(0, 5, 11 + k, 110))
        stim.write(burst + 2 * k + 1, ADDR_STUCK_STATUS, 1 << (2, 3, 4, 1, 5)[k])
    for step in range(16, 20):
        stim.hit(t0 + step * PERIOD + 10, 0, hit_word(0, 1, step, 90))
        stim.hit(t0 + step * PERIOD + 12, 0, hit_word(0, 5, step, 110))
    return t0 + 20 * PERIOD + 4000


def test_stuck_clear_slot_limit():
    stim = StimWriter()
    end = clear_burst(stim, True)
    engine = run_engine(arith.SMALL, stim.text(end))
    assert engine.limits == [(end - 4000 - 20 * PERIOD + 1080 + 1, CLEARS, 0, 14, 15)]
    assert not engine.undecided
    lines = engine.expect_lines()
    inputs = {int(line.split()[1]): int(line.split()[7]) for line in lines
              if line.startswith("STEP ")}
    # Channel 1 stays stuck for step 15 and is stuck again one step later than its own update
    # would give, channel 5 is cleared by the update of step 15
    assert [inputs[step] for step in range(13, 20)] == [0, 0, 0, 2, 2, 0, 0]
    counters = dict(line.split()[1:] for line in lines if line.startswith("CNT "))
    assert counters["MASKED"] == "10" and counters["STUCK_EVENTS"] == "4"


def test_stuck_clear_slot_limit_undecided(tmp_path, capsys):
    stim = StimWriter()
    end = clear_burst(stim, False)
    stim.save(tmp_path / "stim.log", end)
    assert main([str(tmp_path / "stim.log"), str(tmp_path / "expect.log"), "--small"]) == 5
    assert "slot limit cannot be decided" in capsys.readouterr().err


def mask_cfg(mask_on, stuck_steps):
    return mask_on | 8 << 8 | stuck_steps << 16


# Settings written between the seals of settings_burst, with the update each is held for
BURST_SETTINGS = [(9, mask_cfg(47, 32)), (10, mask_cfg(46, 32)), (11, mask_cfg(45, 32)),
                  (12, mask_cfg(45, 4)), (15, mask_cfg(44, 1))]


def settings_burst(stim):
    """Port 0 of the small size in one window of 20 steps at P = 72 and HIT_LATENCY 1023, with
    the reset MASK_CFG. Every channel has a hit in step 0, then hits of steps 9 to 12 and 15 on
    channels 1 and 5 arrive two cycles apart with one MASK_CFG change between every two seals,
    and on time from step 16. The hit of step 15 seals steps 12 to 14."""
    t0 = configure(stim, frame=(20, PERIOD, 1023, 1500))
    stim.window_start(t0, 0)
    for channel in range(8):
        stim.hit(t0 + 2 + channel, 0, hit_word(0, channel, 0, 30 + channel))
    burst = t0 + 1072
    for k, (step, value) in enumerate(BURST_SETTINGS):
        stim.hit(burst + 2 * k, 0, hit_word(0, 1, step, 90))
        stim.hit(burst + 2 * k + 1, 0, hit_word(0, 5, step, 110))
        stim.write(burst + 2 * k + 1, ADDR_MASK_CFG, value)
    for step in range(16, 20):
        stim.hit(t0 + step * PERIOD + 10, 0, hit_word(0, 1, step, 90))
        stim.hit(t0 + step * PERIOD + 12, 0, hit_word(0, 5, step, 110))
    return burst, t0 + 20 * PERIOD + 4000


def test_settings_slot_limit():
    stim = StimWriter()
    burst, end = settings_burst(stim)
    engine = run_engine(arith.SMALL, stim.text(end))
    assert engine.limits == [(burst + 9, SETTINGS, 0, 12, 15)]
    assert not engine.undecided and not engine.unsettled
    assert not engine.limit_lines()

    # The change for step 12 moves to step 15, so steps 12 to 14 keep the change for step 11
    values = dict(BURST_SETTINGS)
    port = engine.ports[0]
    assert [port.settings_for(step)[0] for step in range(9, 17)] == [
        values[9], values[10], values[11], values[11], values[11], values[11], values[15],
        values[15]]

    # Channels 1 and 5 reach a run of 4 in step 12 but are stuck-masked only by the update of
    # step 15 with STUCK_STEPS 1, so their hits of steps 16 to 19 end masked
    lines = engine.expect_lines()
    counters = dict(line.split()[1:] for line in lines if line.startswith("CNT "))
    assert counters["MASKED"] == "8" and counters["STUCK_EVENTS"] == "2"
    inputs = {int(line.split()[1]): int(line.split()[7]) for line in lines
              if line.startswith("STEP ")}
    assert [inputs[step] for step in range(15, 20)] == [2, 0, 0, 0, 0]


def test_unchanged_settings_take_no_slot():
    stim = StimWriter()
    burst, end = settings_burst(stim)
    stim.write(burst + 11, ADDR_MASK_CFG, BURST_SETTINGS[-1][1])
    stim.write(burst + 13, ADDR_RELEASE_STEPS, 128)
    engine = run_engine(arith.SMALL, stim.text(end))
    assert len(engine.limits) == 1
    assert len(engine.ports[0].settings) == 1 + len(BURST_SETTINGS)


def test_reset_segments(tmp_path):
    first = StimWriter()
    t0 = configure(first, frame=(2, PERIOD, 10, 400))
    first.window_start(t0, 0)
    first.hit(t0 + 5, 0, hit_word(0, 3, 0, 90))
    first.window_start(t0 + 2 * PERIOD, 1)
    first.hit(t0 + 2 * PERIOD + 5, 0, hit_word(1, 4, 0, 90))
    cut = t0 + 2 * PERIOD + 400 + 96
    first.read(cut - 10, 0x144, 1)
    second = StimWriter()
    start = configure(second, frame=(2, PERIOD, 10, 400))
    second.window_start(start, 1)
    (tmp_path / "stim.log").write_text(first.text(cut) + "RESET\n" + second.text(start + 2000))
    assert main([str(tmp_path / "stim.log"), str(tmp_path / "expect.log"), "--small"]) == 0
    segments = {}
    current = None
    for line in (tmp_path / "expect.log").read_text().splitlines():
        if line.startswith("SEGMENT "):
            current = int(line.split()[1])
        else:
            segments.setdefault(current, []).append(line.split()[0])
    # The second window of the first segment ends after the reset. Its step 0 ends in cut - 5,
    # so its readout write-back falls in the last cycle before the reset and it comes out. Its
    # step 1 does not, and no counter line is written.
    assert sorted(segments) == [0, 1]
    assert segments[0].count("REC") == 1 and segments[0].count("TRIG") == 1
    assert segments[0].count("STEP") == 3 and "CNT" not in segments[0]
    assert "CUT" in segments[0] and "SKIP" in segments[0] and "RDCNT" in segments[0]
    assert segments[1].count("REC") == 1 and "CNT" in segments[1]


def segment_triggers(path, reset):
    """Triggers that the first of two segments expects when rst_n falls in cycle reset."""
    stim = StimWriter()
    t0 = configure(stim, frame=(2, PERIOD, 10, 400))
    stim.window_start(t0, 0)
    stim.hit(t0 + 5, 0, hit_word(0, 3, 0, 90))
    later = StimWriter()
    path.write_text(stim.text(reset - 1) + "RESET\n" + later.text(200))
    assert main([str(path), str(path.with_suffix(".expect")), "--small"]) == 0
    lines = path.with_suffix(".expect").read_text().split("SEGMENT 1")[0].splitlines()
    cut = [line.split() for line in lines if line.startswith("CUT ")]
    return [int(line.split()[1]) for line in lines if line.startswith("TRIG ")], cut[0][1:]


def test_reset_trigger_first_cycle(tmp_path):
    stim = StimWriter()
    t0 = configure(stim, frame=(2, PERIOD, 10, 400))
    stim.window_start(t0, 0)
    stim.hit(t0 + 5, 0, hit_word(0, 3, 0, 90))
    _, result = run(stim, t0 + 2000)
    issue = result["triggers"][0]

    # Issued in the first cycle with rst_n low, then one cycle into the reset
    assert segment_triggers(tmp_path / "first.log", issue) == ([issue], [str(issue - 1),
                                                                          str(issue)])
    assert segment_triggers(tmp_path / "second.log", issue - 1) == ([], [str(issue - 2),
                                                                          str(issue - 1)])


# ==========================================================================
# WINDOWS, SHEDDING AND OUTPUT
# ==========================================================================
def test_pause_write_and_window_start_same_cycle():
    stim = StimWriter()
    t0 = configure(stim, frame=(1, PERIOD, 0, 400))
    # configure() ends with PAUSE cleared; set it again, then clear it with a start in the same cycle
    stim.write(t0, ADDR_CTRL, 1)
    stim.write(t0 + 10, ADDR_CTRL, 0)
    stim.window_start(t0 + 10, 0)
    stim.window_start(t0 + 11, 0)
    _, result = run(stim, t0 + 2000)
    assert result["counters"]["WIN_REFUSED"] == 1
    assert result["counters"]["WIN_OPENED"] == 1


def test_commit_and_window_start_same_cycle():
    stim = StimWriter()
    t0 = configure(stim, frame=(2, PERIOD, 0, 400))
    stim.window_start(t0, 0)
    stim.write(t0 + 140, ADDR_WIN_LENGTH, 3)
    stim.write(t0 + 150, ADDR_COMMIT, 1)
    stim.window_start(t0 + 150, 1)  # still two steps, commit counts from the next start
    stim.window_start(t0 + 300, 2)  # three steps
    _, result = run(stim, t0 + 4000)
    per_window = {}
    for step in result["steps"]:
        per_window[step[1]] = per_window.get(step[1], 0) + 1
    assert per_window == {0: 2, 1: 2, 2: 3}


def test_eos_rules():
    stim = StimWriter()
    t0 = configure(stim, frame=(8, PERIOD, 0, 400))
    stim.window_start(t0, 0)
    stim.eos(t0 + PERIOD + 20)  # during step 1
    stim.window_start(t0 + 2 * PERIOD, 1)
    stim.eos(t0 + 2 * PERIOD)  # same cycle as the start: one-step window
    _, result = run(stim, t0 + 4000)
    assert [step[2] for step in result["steps"]] == [0, 1, 0]
    first, second = result["records"]
    assert record_field(first, 62, 1) == 1 and record_field(first, 16, 8) == 1
    assert record_field(second, 62, 1) == 1 and record_field(second, 16, 8) == 0


def test_shed_accounting():
    stim = StimWriter()
    caps = [(ADDR_SHED_INPUTS, 2), (ADDR_SHED_SPIKES1, 1), (ADDR_SHED_SPIKES2, 1)]
    t0 = configure(stim, frame=(1, PERIOD, 0, 22 * PERIOD), extra=caps)
    stim.window_start(t0, 0)
    stim.writes(t0 + 2, [(ADDR_WIN_LENGTH, 32), (ADDR_RELEASE_DELAY, 320),
                                 (ADDR_COMMIT, 1)])
    start_b = t0 + PERIOD
    stim.window_start(start_b, 1)
    for step in range(32):
        base = start_b + step * PERIOD + 5
        # input 1: 200, input 2: 60 + 40 (two hits), input 5: 100, input 9: 50
        for k, (channel, amp) in enumerate([(5, 100), (1, 200), (2, 60), (2, 40), (9, 50)]):
            stim.hit(base + k, channel // 8, hit_word(1, channel, step, amp))
    _, result = run(stim, start_b + 20000)
    counters = result["counters"]
    shed_steps = [step for step in result["steps"] if step[5] == 1 and step[1] == 1]
    assert shed_steps and counters["SHED_STEPS"] == len(shed_steps) + 1
    assert all(step[6] == 2 for step in shed_steps)
    # kept events are inputs 1 and 2 (three hits), shed are inputs 5 and 9
    assert counters["SHED"] == 2 * len(shed_steps)
    assert counters["BINNED"] == 5 * 32 - counters["SHED"]
    record = result["records"][1]
    assert record_field(record, 60, 1) == 1
    assert record_field(record, 24, 12) == counters["SHED"]
    assert conserved(counters)


def test_step_start_and_cycles():
    stim = StimWriter()
    t0 = configure(stim, frame=(3, PERIOD, 0, 400))
    stim.window_start(t0, 0)
    for k in range(3):
        stim.hit(t0 + 5 + k, 0, hit_word(0, k, 0, 90))
    _, result = run(stim, t0 + 4000)
    steps = result["steps"]
    assert [step[3] for step in steps] == [t0 + PERIOD * (k + 1) + 400 for k in range(3)]
    assert steps[0][4] == 18 + 3 and steps[0][6] == 3
    assert result["triggers"] == [steps[2][3] + steps[2][4] + 3]


@pytest.mark.parametrize("period,error", [(64, 1), (71, 1), (72, 0), (1023, 0), (1024, 1)])
def test_step_period_range(period, error):
    engine = Engine(arith.SMALL, Stimulus(text="END 0\n"))
    assert engine.apb_write(0, ADDR_STEP_PERIOD, period) == error
    assert engine.shadows[ADDR_STEP_PERIOD] == (96 if error else period)


def test_release_delay_default():
    assert SHADOWS[ADDR_RELEASE_DELAY][1] == 384
    assert min_release_delay(arith.FULL, 96) == 384
    assert min_release_delay(arith.SMALL, 96) == 96 + 64


@pytest.mark.parametrize("small,latency", [(True, 10), (False, 96)])
@pytest.mark.parametrize("margin", [-1, 0])
def test_release_delay_minimum(tmp_path, small, latency, margin):
    geometry = arith.SMALL if small else arith.FULL
    minimum = latency + 4 * geometry.ch_per_port + 32
    assert min_release_delay(geometry, latency) == minimum
    stim = StimWriter()
    t0 = configure(stim, frame=(2, PERIOD, latency, minimum + margin))
    stim.window_start(t0, 0)
    stim.save(tmp_path / "stim.log", t0 + 3000)
    assert main([str(tmp_path / "stim.log"), str(tmp_path / "expect.log")]
                + (["--small"] if small else [])) == 0
    lines = (tmp_path / "expect.log").read_text().splitlines()
    steps = [line.split() for line in lines if line.startswith("STEP ")]

    # Below the minimum neither release is known, one cycle above the last seal may be in time
    if margin < 0:
        assert steps == [] and "SKIP 0 1" in lines
        assert "CNTRANGE RELEASE_MISS 0 2" in lines
        assert not any(line.startswith("CNT RELEASE_MISS") for line in lines)
    else:
        assert [int(step[4]) for step in steps] == [t0 + PERIOD * (k + 1) + minimum
                                                    for k in range(2)]
        assert "CNT RELEASE_MISS 0" in lines and "CNT BINNED+SHED" not in " ".join(lines)


def test_release_before_timer_seal_misses(tmp_path):
    stim = StimWriter()
    t0 = configure(stim, frame=(3, PERIOD, 100, 50))
    stim.window_start(t0, 0)
    stim.save(tmp_path / "stim.log", t0 + 3000)
    assert main([str(tmp_path / "stim.log"), str(tmp_path / "expect.log"), "--small"]) == 0
    assert "CNTRANGE RELEASE_MISS 1 3" in (tmp_path / "expect.log").read_text().splitlines()


def test_effective_latency():
    def window(latency, first, last=None):
        steps = [] if last is None else [SimpleNamespace(gsn=last)]
        return SimpleNamespace(hit_latency=latency, base_gsn=first, steps=steps)

    longest = window(1023, 0, 9)
    assert effective_latency(window(96, 10), [longest]) == 1020
    assert min_release_delay(arith.FULL, effective_latency(window(96, 10), [longest])) == 1308
    assert effective_latency(window(96, 9 + 308), [longest]) == 99
    assert effective_latency(window(96, 9 + 309), [longest]) == 96
    assert effective_latency(window(951, 10), [longest]) == 1020
    middle = window(400, 10, 20)
    assert effective_latency(window(96, 21), [longest, middle]) == 1023 - 3 * 12


def skew_stimulus(delay_b, resync=False):
    """Window A at HIT_LATENCY 1023 with port 0 hit early in every step, then window B at
    HIT_LATENCY 96, both at the small size."""
    stim = StimWriter()
    t0 = configure(stim, frame=(4, PERIOD, 1023, 1023 + 64))
    stim.window_start(t0, 0)
    stim.writes(t0 + 10, [(ADDR_HIT_LATENCY, 96), (ADDR_RELEASE_DELAY, delay_b),
                          (ADDR_COMMIT, 1)])
    start_b = t0 + 4 * PERIOD
    stim.window_start(start_b, 1)
    for gsn in range(8):
        tag, step = (0, gsn) if gsn < 4 else (1, gsn - 4)
        for channel in range(8):
            stim.hit(t0 + gsn * PERIOD + 2 + channel, 0, hit_word(tag, channel, step, 60 + gsn))
    end = start_b + 4 * PERIOD + 3000
    if resync:
        stim.read(end, 0x130, 8)
        stim.writes(end + 10, [(ADDR_RELEASE_DELAY, 1084), (ADDR_COMMIT, 1)])
        stim.window_start(end + 100, 2)
        stim.hit(end + 105, 0, hit_word(2, 3, 0, 90))
        end += 100 + 4 * PERIOD + 3000
    return stim, end


# Below the minimum the region starts at B's first step, or at A's last step when that step
# starts no earlier than the nominal release of B's first step and can count it for shed mode
@pytest.mark.parametrize("delay_b,first", [(1084, None), (1083, 4), (160, 3)])
def test_skew_latency_drop(tmp_path, delay_b, first):
    stim, end = skew_stimulus(delay_b)
    stim.save(tmp_path / "stim.log", end)
    assert main([str(tmp_path / "stim.log"), str(tmp_path / "expect.log"), "--small"]) == 0
    lines = (tmp_path / "expect.log").read_text().splitlines()
    steps = [int(line.split()[1]) for line in lines if line.startswith("STEP ")]
    records = [line.split() for line in lines if line.startswith("REC ")]
    assert len(records) == 2
    if first is not None:
        assert steps == list(range(first)) and "SKIP %d 7" % first in lines
        assert "CNTRANGE RELEASE_MISS 0 4" in lines and "CNT BINNED+SHED 64" in lines
        assert [len(record) for record in records] == [3 if first == 4 else 4, 4]
    else:
        assert steps == list(range(8)) and "CNT RELEASE_MISS 0" in lines
        assert all(len(record) == 3 for record in records)


def test_skew_latency_drop_resynchronised(tmp_path):
    stim, end = skew_stimulus(160, resync=True)
    stim.save(tmp_path / "stim.log", end)
    assert main([str(tmp_path / "stim.log"), str(tmp_path / "expect.log"), "--small"]) == 0
    lines = (tmp_path / "expect.log").read_text().splitlines()
    steps = [int(line.split()[1]) for line in lines if line.startswith("STEP ")]
    assert steps == [0, 1, 2] + list(range(8, 12)) and "SKIP 3 7" in lines
    records = [line.split() for line in lines if line.startswith("REC ")]
    assert [len(record) for record in records] == [4, 4, 3]


@pytest.mark.parametrize("initial,offset,written,overrun", [
    (96, 5, 20, 1),  # lowered during the step
    (96, 19, 20, 1),  # visible in the decision cycle
    (96, 20, 20, 0),  # write of the decision cycle is seen one cycle later
    (20, 5, 96, 0),  # raised during the step
])
def test_step_budget_read_in_decision_cycle(initial, offset, written, overrun):
    stim = StimWriter()
    t0 = configure(stim, frame=(1, PERIOD, 0, 400), extra=[(ADDR_STEP_BUDGET, initial)])
    stim.window_start(t0, 0)
    for k in range(3):
        stim.hit(t0 + 5 + k, 0, hit_word(0, k, 0, 90))
    start = t0 + PERIOD + 400
    stim.write(start + offset, ADDR_STEP_BUDGET, written)
    _, result = run(stim, t0 + 3000)
    assert result["steps"][0][3:5] == [start, 21]
    assert result["counters"]["STEP_OVERRUN"] == overrun
    assert result["counters"]["STEP_MAX"] == 21


def dense_lane_stimulus(delay, steps=40, period=96):
    """Every channel of port 0 hit in every step, so lane 0 gets 64 events per step."""
    # The amplitude alternates to keep the channels out of the stuck mask
    stim = StimWriter()
    t0 = configure(stim, frame=(steps, period, 10, delay), channels=64)
    stim.window_start(t0, 0)
    for step in range(steps):
        for channel in range(64):
            stim.hit(t0 + step * period + 2 + channel, 0,
                     hit_word(0, channel, step, 100 + step % 2))
    return stim, t0 + steps * period + delay + 2000


def test_pool_overflow_fails_model(tmp_path, capsys):
    stim, end = dense_lane_stimulus(22 * 96)
    stim.save(tmp_path / "stim.log", end)
    status = main([str(tmp_path / "stim.log"), str(tmp_path / "expect.log")])
    assert status != 0
    message = capsys.readouterr().err
    assert "lane 0" in message and "pool" in message


def test_pool_stall_resynchronised(tmp_path):
    stim, end = dense_lane_stimulus(22 * 96)
    drained = end - 1000
    stim.read(drained - 8, 0x130, 39)
    stim.read(drained, 0x130, 40)
    t0 = drained + 100
    stim.window_start(t0, 1)
    for step in range(4):
        stim.hit(t0 + step * 96 + 5, 0, hit_word(1, 3 + step, step, 120))
    end = t0 + 40 * 96 + 22 * 96 + 2000
    stim.save(tmp_path / "stim.log", end)
    assert main([str(tmp_path / "stim.log"), str(tmp_path / "expect.log")]) == 0
    lines = (tmp_path / "expect.log").read_text().splitlines()
    assert "SKIP 0 39" in lines
    steps = [int(line.split()[1]) for line in lines if line.startswith("STEP ")]
    assert steps == list(range(40, 80))
    records = [line.split() for line in lines if line.startswith("REC ")]
    assert len(records) == 2 and len(records[0]) == 4 and len(records[1]) == 3
    names = [line.split()[1] for line in lines if line.startswith("CNT ")]
    assert "BINNED+SHED" in names and "POOL_STALL" not in names and "ACCEPTED" in names


def test_pool_stall_needs_drained_read(tmp_path):
    stim, end = dense_lane_stimulus(22 * 96)
    stim.read(end - 1000, 0x130, 39)
    t0 = end - 900
    stim.window_start(t0, 1)
    stim.save(tmp_path / "stim.log", t0 + 40 * 96 + 22 * 96 + 2000)
    assert main([str(tmp_path / "stim.log"), str(tmp_path / "expect.log")]) == 4


def test_pool_within_capacity(tmp_path):
    stim, end = dense_lane_stimulus(384)
    stim.save(tmp_path / "stim.log", end)
    assert main([str(tmp_path / "stim.log"), str(tmp_path / "expect.log")]) == 0
    counters = dict(line.split()[1:] for line in (tmp_path / "expect.log").read_text().splitlines()
                    if line.startswith("CNT "))
    assert counters["POOL_STALL"] == "0" and counters["RELEASE_MISS"] == "0"
    assert counters["BINNED"] == str(40 * 64)


def test_record_fifo_full_with_pop_same_cycle():
    stim, t0, push = stalled_stream_stimulus(10)
    stim.tready(push[8], 1)
    _, result = run(stim, t0 + 20000)
    counters = result["counters"]
    assert counters["RECORDS"] == 9 and counters["RECORDS_DROPPED"] == 1
    assert [record_field(word, 48, 8) for word in result["records"]] == [0, 1, 2, 3, 4, 5, 6, 7, 9]


def test_parameter_queue_refusal():
    stim = StimWriter()
    t0 = configure(stim, frame=(1, PERIOD, 0, 22 * PERIOD))
    for k in range(5):
        stim.window_start(t0 + k * PERIOD, k)
        stim.write(t0 + k * PERIOD + 4, ADDR_COMMIT, 1)
    _, result = run(stim, t0 + 20000)
    # four entries are in flight when the fifth start arrives
    assert result["counters"]["WIN_REFUSED"] == 1
    assert result["counters"]["WIN_OPENED"] == 4


LONG_CAPS = [(ADDR_SHED_INPUTS, 200), (ADDR_SHED_SPIKES1, 100), (ADDR_SHED_SPIKES2, 50)]  # 368
SHORT_CAPS = [(ADDR_SHED_INPUTS, 30), (ADDR_SHED_SPIKES1, 12), (ADDR_SHED_SPIKES2, 6)]  # 66


def refused_commits(stim, end):
    """Cycles of the COMMIT writes that the model refuses, every one logged as accepted."""
    engine = Engine(arith.SMALL, Stimulus(text=stim.text(end)))
    engine.run()
    return engine, [cycle for cycle, addr, _ in engine.apb_mismatch if addr == ADDR_COMMIT]


def test_commit_caps_against_sets_in_flight():
    stim = StimWriter()
    t0 = configure(stim, frame=(2, 600, 10, 400), extra=LONG_CAPS)
    stim.window_start(t0, 0)

    # The entry's cost against the shadows' period, then the shadows' cost against the entry's
    first = stim.writes(t0 + 10, SHORT_CAPS + [(ADDR_STEP_PERIOD, 368)])
    stim.writes(first, [(ADDR_COMMIT, 1), (ADDR_STEP_PERIOD, 369), (ADDR_COMMIT, 1)])
    stim.window_start(t0 + 1200, 1)
    second = stim.writes(t0 + 1210, [(ADDR_STEP_PERIOD, 600)] + LONG_CAPS[:2]
                         + [(ADDR_SHED_SPIKES2, 51)])
    stim.writes(second, [(ADDR_COMMIT, 1), (ADDR_SHED_SPIKES2, 50), (ADDR_COMMIT, 1)])
    stim.window_start(t0 + 1200 + 2 * 369, 2)
    engine, refused = refused_commits(stim, t0 + 8000)
    assert refused == [first, second]
    assert [window.period for window in engine.windows] == [600, 369, 600]
    assert [len(window.steps) for window in engine.windows] == [2, 2, 2]


def test_commit_refused_has_no_effect():
    stim = StimWriter()
    t0 = configure(stim, frame=(2, 600, 10, 400), extra=LONG_CAPS)
    stim.window_start(t0, 0)
    cycle = stim.writes(t0 + 10, SHORT_CAPS + [(ADDR_STEP_PERIOD, 368), (ADDR_WIN_LENGTH, 3)])
    stim.write(cycle, ADDR_COMMIT, 1, slverr=1)
    stim.window_start(t0 + 1200, 1)
    engine = Engine(arith.SMALL, Stimulus(text=stim.text(t0 + 6000)))
    engine.run()
    assert not engine.apb_refused and not engine.apb_mismatch
    assert [(window.period, len(window.steps)) for window in engine.windows] == [(600, 2)] * 2
    assert len(engine.entries) == 1
    assert engine.status(t0 + 1099)[0] >> 4 & 1 == 0
    assert any("shares the newest entry" in text for text in engine.warnings)


def test_commit_sees_the_queue_of_its_setup_cycle():
    stim = StimWriter()
    t0 = configure(stim, frame=(1, 600, 10, 400), extra=SHORT_CAPS)
    stim.window_start(t0, 0)
    cycle = stim.writes(t0 + 10, LONG_CAPS)
    stim.write(cycle, ADDR_COMMIT, 1)
    t1 = t0 + 600
    stim.window_start(t1, 1)
    engine = Engine(arith.SMALL, Stimulus(text=stim.text(t1 + 4000)))
    engine.run()
    assert not engine.apb_mismatch
    short, long = engine.entries
    push = engine.windows[1].record_cycle
    assert long.alloc_cycle == t1 and push > t1

    # Allocated from the cycle after its start, freed in the cycle after its record
    engine.shadows.update(dict(SHORT_CAPS))
    engine.shadows[ADDR_STEP_PERIOD] = 368
    assert not engine.commit_refused(t1)
    assert engine.commit_refused(t1 + 1)
    assert engine.commit_refused(push)
    # The newest entry stays allocated after its record
    assert engine.commit_refused(push + 1000)

    # One below the cost of the entry
    engine.shadows[ADDR_STEP_PERIOD] = 369
    assert not engine.commit_refused(t1 + 1)


def test_commit_after_the_older_entry_is_freed():
    stim = StimWriter()
    t0 = configure(stim, frame=(1, 600, 10, 400), extra=LONG_CAPS)
    stim.window_start(t0, 0)
    cycle = stim.writes(t0 + 10, SHORT_CAPS + [(ADDR_STEP_PERIOD, 369), (ADDR_WIN_LENGTH, 4)])
    stim.write(cycle, ADDR_COMMIT, 1)
    t1 = t0 + 600
    stim.window_start(t1, 1)
    late = stim.write(t1 + 4, ADDR_STEP_PERIOD, 368)
    stim.write(late, ADDR_COMMIT, 1)
    engine = Engine(arith.SMALL, Stimulus(text=stim.text(t1 + 8000)))
    engine.run()
    long, short = engine.entries
    free = long.free_from()
    assert free == engine.windows[0].record_cycle + 1 and free > t1 + 6
    assert [cycle for cycle, _, _ in engine.apb_mismatch] == [late]

    # The same shadows pass once the long set has left the queue
    assert engine.commit_refused(free - 1)
    assert not engine.commit_refused(free)


def test_shadow_write_withdraws_commit():
    stim = StimWriter()
    t0 = configure(stim, frame=(2, PERIOD, 10, 400))
    stim.window_start(t0, 0)
    cycle = stim.write(t0 + 10, ADDR_WIN_LENGTH, 3)
    cycle = stim.write(cycle, ADDR_COMMIT, 1)
    stim.write(cycle, ADDR_WIN_LENGTH, 4)
    t1 = t0 + 2 * PERIOD
    stim.window_start(t1, 1)  # shares the first entry, two steps

    # A shadow write in the cycle of a start: the start takes the shadows before it
    cycle = stim.write(t1 + 10, ADDR_COMMIT, 1)
    t2 = t1 + 2 * PERIOD
    stim.write(t2, ADDR_WIN_LENGTH, 1)
    stim.window_start(t2, 2)  # four steps
    stim.window_start(t2 + 4 * PERIOD, 3)  # shares, four steps
    engine = Engine(arith.SMALL, Stimulus(text=stim.text(t2 + 8000)))
    engine.run()
    assert not engine.apb_mismatch
    assert [len(window.steps) for window in engine.windows] == [2, 2, 4, 4]
    assert len(engine.entries) == 2 and not engine.commit_pending


def test_start_refused_without_commit_and_queue():
    stim = StimWriter()
    cycle = stim.write(START, ADDR_WIN_LENGTH, 2)
    stim.write(cycle, ADDR_CTRL, 0)
    stim.window_start(START + 20, 0)
    cycle = stim.write(START + 30, ADDR_COMMIT, 0)
    stim.window_start(START + 40, 1)
    stim.write(START + 50, ADDR_COMMIT, 1)
    stim.window_start(START + 60, 2)
    _, result = run(stim, START + 3000)
    assert result["counters"]["WIN_REFUSED"] == 2
    assert result["counters"]["WIN_OPENED"] == 1
    assert [step[2] for step in result["steps"]] == [0, 1]


def test_refused_commit_that_the_model_accepts_fails(tmp_path, capsys):
    stim = StimWriter()
    t0 = configure(stim, frame=(2, 600, 10, 400), extra=LONG_CAPS)
    stim.window_start(t0, 0)
    cycle = stim.writes(t0 + 10, SHORT_CAPS + [(ADDR_STEP_PERIOD, 369)])
    stim.write(cycle, ADDR_COMMIT, 1, slverr=1)
    stim.save(tmp_path / "stim.log", t0 + 4000)
    assert main([str(tmp_path / "stim.log"), str(tmp_path / "expect.log"), "--small"]) == 3
    assert ("APB write 000c data 00000001 at %d should not end in PSLVERR" % cycle
            in capsys.readouterr().err)


# ==========================================================================
# REGISTERED TIMING PINS
# ==========================================================================
def refusal_cycles(engine):
    return [cycle for cycle, *_ in engine.counters["WIN_REFUSED"]]


def test_start_decided_one_cycle_after_the_pin():
    stim = StimWriter()
    pin = configure(stim, frame=(2, PERIOD, 10, 400))
    stim.add(pin, "WS %d 3" % pin)
    stim.hit(pin + 1, 0, hit_word(3, 0, 0, 40))  # start cycle, the window is not there yet
    stim.hit(pin + 2, 0, hit_word(3, 1, 0, 40))
    engine, result = run(stim, pin + 3000)
    assert [window.t0 for window in engine.windows] == [pin + 1]
    assert [step.start for step in engine.steps] == [pin + 1, pin + 1 + PERIOD]
    assert result["counters"]["REJ_TIMESTAMP"] == 1 and result["counters"]["BINNED"] == 1


@pytest.mark.parametrize("offset,lengths,taken", [(-1, [2, 3, 3], 0), (0, [2, 2, 3], 300)])
def test_commit_in_pin_cycle_and_start_cycle(offset, lengths, taken):
    stim = StimWriter()
    t0 = configure(stim, frame=(2, PERIOD, 0, 400))
    stim.window_start(t0, 0)
    stim.write(t0 + 140, ADDR_WIN_LENGTH, 3)
    t1 = t0 + 200
    stim.write(t1 + offset, ADDR_COMMIT, 1)
    stim.window_start(t1, 1)
    stim.window_start(t1 + 300, 2)
    engine, _ = run(stim, t1 + 4000)
    assert [len(window.steps) for window in engine.windows] == lengths
    assert [entry.alloc_cycle for entry in engine.entries] == [t0, t1 + taken]


@pytest.mark.parametrize("offset,lengths,entries", [(-1, [2, 2], 1), (0, [2, 3], 2)])
def test_shadow_write_in_pin_cycle_and_start_cycle(offset, lengths, entries):
    stim = StimWriter()
    t0 = configure(stim, frame=(2, PERIOD, 0, 400))
    stim.window_start(t0, 0)
    cycle = stim.write(t0 + 140, ADDR_WIN_LENGTH, 3)
    stim.write(cycle, ADDR_COMMIT, 1)
    t1 = t0 + 200
    stim.write(t1 + offset, ADDR_WIN_LENGTH, 4)
    stim.window_start(t1, 1)
    engine, _ = run(stim, t1 + 4000)
    assert [len(window.steps) for window in engine.windows] == lengths
    assert len(engine.entries) == entries and not engine.commit_pending
    assert engine.shadows[ADDR_WIN_LENGTH] == 4


@pytest.mark.parametrize("offset,opened", [(-1, False), (0, True)])
def test_shadow_write_before_the_first_start(offset, opened):
    stim = StimWriter()
    t0 = configure(stim, frame=(2, PERIOD, 0, 400))
    stim.write(t0 + offset, ADDR_WIN_LENGTH, 3)
    stim.window_start(t0, 0)
    engine, _ = run(stim, t0 + 3000)
    assert [len(window.steps) for window in engine.windows] == ([2] if opened else [])
    assert refusal_cycles(engine) == ([] if opened else [t0])


@pytest.mark.parametrize("value,offset,opened", [(0, -1, True), (0, 0, False), (1, -1, False),
                                                 (1, 0, True)])
def test_pause_write_in_pin_cycle_and_start_cycle(value, offset, opened):
    stim = StimWriter()
    t0 = configure(stim, frame=(1, PERIOD, 0, 400))
    stim.write(t0, ADDR_CTRL, 1 - value)
    t1 = t0 + 20
    stim.write(t1 + offset, ADDR_CTRL, value)
    stim.window_start(t1, 0)
    engine, _ = run(stim, t1 + 2000)
    assert [window.t0 for window in engine.windows] == ([t1] if opened else [])
    assert refusal_cycles(engine) == ([] if opened else [t1])
    assert [first for first, *_ in engine.irq_sets[IRQ_WIN_REFUSED]] == ([] if opened
                                                                        else [t1 + 2])


@pytest.mark.parametrize("first_refused", [False, True])
def test_starts_in_consecutive_cycles(first_refused):
    stim = StimWriter()
    t0 = configure(stim, frame=(1, PERIOD, 0, 400))
    if first_refused:
        stim.write(t0 - 4, ADDR_CTRL, 1)
        stim.write(t0, ADDR_CTRL, 0)  # PAUSE is still 1 for the first start
    stim.window_start(t0, 0)
    stim.window_start(t0 + 1, 1)
    engine, _ = run(stim, t0 + 2000)
    if first_refused:
        assert [(window.tag, window.t0) for window in engine.windows] == [(1, t0 + 1)]
        assert refusal_cycles(engine) == [t0]
    else:
        assert [(window.tag, window.t0) for window in engine.windows] == [(0, t0)]
        assert refusal_cycles(engine) == [t0 + 1]


# eos pin one cycle before, with and one cycle after the start pin
@pytest.mark.parametrize("offset,steps,eos", [(-1, 3, 0), (0, 1, 1), (1, 1, 1)])
def test_eos_sampled_around_the_start(offset, steps, eos):
    stim = StimWriter()
    t0 = configure(stim, frame=(3, PERIOD, 0, 400))
    pin = t0 - 1
    stim.add(pin, "WS %d 0" % pin)
    stim.add(pin + offset, "EOS %d" % (pin + offset))
    _, result = run(stim, t0 + 4000)
    assert len(result["steps"]) == steps
    assert record_field(result["records"][0], 62, 1) == eos


def full_queue(stim):
    """Four one-step windows, each on its own entry, and a commit pending after them."""
    t0 = configure(stim, frame=(1, PERIOD, 0, 22 * PERIOD))
    for k in range(4):
        stim.window_start(t0 + k * PERIOD, k)
        stim.write(t0 + k * PERIOD + 4, ADDR_COMMIT, 1)
    return t0


@pytest.mark.parametrize("offset,opened", [(-1, False), (0, True)])
def test_start_against_full_parameter_queue(offset, opened):
    probe = StimWriter()
    t0 = full_queue(probe)
    engine, _ = run(probe, t0 + 20000)
    free = engine.entries[0].free_from()
    assert free > t0 + 4 * PERIOD

    stim = StimWriter()
    full_queue(stim)
    stim.window_start(free + offset, 4)
    engine, _ = run(stim, t0 + 20000)
    assert [window.t0 for window in engine.windows[4:]] == ([free] if opened else [])
    assert refusal_cycles(engine) == ([] if opened else [free - 1])


@pytest.mark.parametrize("start,opened", [(INIT_CYCLES - 1, False), (INIT_CYCLES, True)])
def test_start_at_the_end_of_init(start, opened):
    stim = StimWriter()
    cycle = stim.writes(2, [(ADDR_WIN_LENGTH, 1), (ADDR_STEP_PERIOD, PERIOD),
                            (ADDR_SHED_INPUTS, 8), (ADDR_SHED_SPIKES1, 4), (ADDR_SHED_SPIKES2, 2),
                            (ADDR_HIT_LATENCY, 0), (ADDR_COMMIT, 1), (ADDR_CTRL, 0)])
    assert cycle < start - 1
    stim.window_start(start, 0)
    engine, _ = run(stim, start + 2000)
    assert [window.t0 for window in engine.windows] == ([start] if opened else [])
    assert refusal_cycles(engine) == ([] if opened else [start])


def test_pin_in_the_last_cycle_is_lost():
    stim = StimWriter()
    t0 = configure(stim, frame=(1, PERIOD, 0, 400))
    end = t0 + 500
    stim.window_start(end + 1, 0)
    engine, _ = run(stim, end)
    assert not engine.windows and not engine.counters["WIN_REFUSED"]

    # Without an END line the last logged cycle ends the segment
    stimulus = Stimulus(text="APB 290 R 000 cb5e0100 0\nWS 300 0\nEOS 300\n")
    assert stimulus.end == 300 and len(stimulus.lines) == 1


# ==========================================================================
# REGISTER WRITE ACCEPTANCE
# ==========================================================================
def strobe_write(stim, cycle, addr, data, slverr, strobe):
    """A write line as the testbench logs it, with PSTRB."""
    stim.add(cycle, "APB %d W %04x %08x %d %x" % (cycle, addr, data, slverr, strobe))
    return cycle + 2


@pytest.mark.parametrize("addr,data,refused", [
    (ADDR_WIN_LENGTH, 256, False), (ADDR_WIN_LENGTH, 257, True), (ADDR_WIN_LENGTH, 0x201, True),
    (ADDR_WIN_LENGTH, 0, True), (ADDR_STEP_PERIOD, 0x400 | 96, True),
    (ADDR_STEP_PERIOD, 0x8000_0000 | 96, True), (ADDR_HIT_LATENCY, 0, False),
    (ADDR_HIT_LATENCY, 1023, False), (ADDR_HIT_LATENCY, 1024, True),
    (ADDR_HIT_LATENCY, 0xFFFF_FFFF, True), (ADDR_RELEASE_DELAY, 4095, False),
    (ADDR_RELEASE_DELAY, 4096 | 384, True), (ADDR_L1_THR, 32767, False),
    (ADDR_L1_THR, 32768, True), (ADDR_L1_THR, 0xFFFF_FC00, True),
    (ADDR_L2_THR, 0x8000_0400, True), (ADDR_RO_THR, 1, False), (ADDR_RO_THR, 0x1_0400, True),
    (ADDR_TRIG_LATENCY, 1023, False), (ADDR_TRIG_LATENCY, 0x400, True),
])
def test_numeric_shadow_checked_on_the_whole_word(addr, data, refused):
    engine = Engine(arith.SMALL, Stimulus(text="END 0\n"))
    reset = engine.shadows[addr]
    assert engine.write_refused(200, addr, data) == refused
    assert engine.apb_write(200, addr, data) == int(refused)
    assert engine.shadows[addr] == (reset if refused else data)
    assert engine.commit_pending == refused


@pytest.mark.parametrize("addr,data,value", [
    (ADDR_L1_CFG, 0xFFFF_F0C0, 0xC0), (ADDR_CLASS_THR, 0xFFFF_8000, 0x8000),
    (ADDR_SHED_INPUTS, 0x200, 0), (ADDR_MASK_CFG, 0xFF00_0000 | 48, 48),
])
def test_other_registers_ignore_bits_outside_the_field(addr, data, value):
    engine = Engine(arith.SMALL, Stimulus(text="END 0\n"))
    assert not engine.write_refused(200, addr, data)
    assert engine.apb_write(200, addr, data) == 0
    seen = engine.shadows[addr] if addr in SHADOWS else engine.globals[addr]
    assert seen == value


def test_partial_strobe_refused():
    engine = Engine(arith.SMALL, Stimulus(text="END 0\n"))
    for strobe in range(15):
        assert engine.write_refused(200, ADDR_COMMIT, 1, strobe)
        assert engine.write_refused(200, ADDR_HIT_LATENCY, 10, strobe)
        assert engine.write_refused(200, ADDR_MASK_CFG, 0, strobe)
    assert not engine.write_refused(200, ADDR_COMMIT, 1, 0xF)
    assert engine.apb_write(200, ADDR_HIT_LATENCY, 10, 0x7) == 1
    assert engine.shadows[ADDR_HIT_LATENCY] == 96 and engine.commit_pending


def test_refused_writes_keep_the_commit():
    stim = StimWriter()
    t0 = configure(stim, frame=(2, PERIOD, 10, 400))
    cycle = t0 - 8
    cycle = strobe_write(stim, cycle, ADDR_WIN_LENGTH, 0x201, 1, 0xF)
    cycle = strobe_write(stim, cycle, ADDR_HIT_LATENCY, 1024, 1, 0xF)
    cycle = strobe_write(stim, cycle, ADDR_L1_THR, 0xFFFF_FC00, 1, 0xF)
    strobe_write(stim, cycle, ADDR_WIN_LENGTH, 3, 1, 0x3)
    stim.window_start(t0, 0)
    engine = Engine(arith.SMALL, Stimulus(text=stim.text(t0 + 3000)))
    engine.run()
    assert not engine.apb_mismatch and not engine.apb_refused
    assert len(engine.entries) == 1
    window = engine.windows[0]
    assert len(window.steps) == 2 and window.hit_latency == 10


def test_partial_strobe_commits_refused_with_the_log():
    # The COMMIT writes after the shadow write are all partial, so the start finds no set
    stim = StimWriter()
    cycle = stim.write(START, ADDR_WIN_LENGTH, 2)
    for strobe in range(15):
        cycle = strobe_write(stim, cycle, ADDR_COMMIT, 0xFFFF_FFFF, 1, strobe)
    cycle = stim.write(cycle, ADDR_CTRL, 0)
    stim.window_start(cycle + 10, 0)
    engine = Engine(arith.SMALL, Stimulus(text=stim.text(cycle + 3000)))
    engine.run()
    assert not engine.apb_mismatch and not engine.apb_refused
    assert not engine.windows and not engine.entries


def test_partial_strobe_taken_is_an_error():
    stim = StimWriter()
    cycle = strobe_write(stim, START, ADDR_TRIG_LATENCY, 5, 0, 0xE)
    strobe_write(stim, cycle, ADDR_COMMIT, 1, 0, 0x1)
    engine = Engine(arith.SMALL, Stimulus(text=stim.text(START + 100)))
    engine.run()
    assert [(cycle, addr) for cycle, addr, _ in engine.apb_mismatch] == [
        (START, ADDR_TRIG_LATENCY), (START + 2, ADDR_COMMIT)]
    assert engine.shadows[ADDR_TRIG_LATENCY] == 0


def test_refusal_that_the_model_would_not_make_fails(tmp_path, capsys):
    stim = StimWriter()
    cycle = strobe_write(stim, START, ADDR_HIT_LATENCY, 1023, 1, 0xF)
    cycle = strobe_write(stim, cycle, ADDR_L1_CFG, 0xFFFF_F0C0, 1, 0xF)
    strobe_write(stim, cycle, ADDR_RELEASE_DELAY, 4096, 1, 0xF)
    stim.save(tmp_path / "stim.log", START + 100)
    assert main([str(tmp_path / "stim.log"), str(tmp_path / "expect.log"), "--small"]) == 3
    err = capsys.readouterr().err
    assert "APB write 0018 data 000003ff at %d should not end in PSLVERR" % START in err
    assert "APB write 0020 data fffff0c0 at %d should not end in PSLVERR" % (START + 2) in err
    assert "APB write 001c" not in err


def test_table_command_refusals_with_the_log():
    stim = StimWriter()
    cycle = stim.writes(START, [(ADDR_TBL_INDEX, 2 << 16 | 3), (ADDR_TBL_DATA, 0x55_1234)])
    cycle = strobe_write(stim, cycle, ADDR_TBL_CMD, 1, 0, 0xF)
    cycle = strobe_write(stim, cycle, ADDR_TBL_CMD, 3, 1, 0xF)
    cycle = strobe_write(stim, cycle, ADDR_TBL_CMD, 2, 1, 0x7)
    refused_valid = cycle
    cycle = strobe_write(stim, cycle, ADDR_TBL_CMD, 2, 1, 0xF)
    cycle = stim.write(cycle, ADDR_CTRL, 0)
    strobe_write(stim, cycle + 4, ADDR_TBL_CMD, 2, 1, 0xF)
    engine = Engine(arith.SMALL, Stimulus(text=stim.text(cycle + 100)))
    engine.run()
    assert not engine.apb_mismatch
    assert engine.apb_refused == [(refused_valid, ADDR_TBL_CMD, 2)]
    assert engine.nrn_thr[0, 3] == 0x1234 and engine.nrn_decay[0, 3] == 0x55


def test_table_command_decided_in_its_setup_cycle():
    # Set up in the last init cycle it is refused, set up in the first cycle after it accepted
    stim = StimWriter()
    strobe_write(stim, 128, ADDR_TBL_CMD, 2, 1, 0xF)
    strobe_write(stim, 131, ADDR_TBL_CMD, 2, 0, 0xF)
    engine = Engine(arith.SMALL, Stimulus(text=stim.text(200)))
    engine.run()
    assert not engine.apb_mismatch and not engine.apb_refused
    assert engine.write_refused(128, ADDR_TBL_CMD, 2)
    assert not engine.write_refused(129, ADDR_TBL_CMD, 2)


def test_log_without_strobe_only_warns():
    stim = StimWriter()
    cycle = stim.write(START, ADDR_HIT_LATENCY, 20, slverr=1)
    stim.write(cycle, ADDR_HIT_LATENCY, 1024, slverr=1)
    engine = Engine(arith.SMALL, Stimulus(text=stim.text(START + 100)))
    engine.run()
    assert not engine.apb_mismatch and not engine.apb_refused
    assert engine.warnings == ["APB write 0018 at %d ended in PSLVERR" % START]
    assert engine.shadows[ADDR_HIT_LATENCY] == 96


def read_expectations(lines):
    reads = {}
    for line in lines:
        fields = line.split()
        if fields[0] == "RD":
            reads[(int(fields[1]), int(fields[2], 16))] = (int(fields[3], 16), int(fields[4], 16),
                                                           int(fields[5]))
        elif fields[0] == "RDCNT":
            reads[(int(fields[1]), int(fields[2], 16))] = (int(fields[3]), int(fields[4]))
    return reads


def test_register_reads():
    stim = StimWriter()
    stim.read(2, 0x008, 0)
    t0 = configure(stim, frame=(2, PERIOD, 10, 400))
    stim.write(t0 - 6, ADDR_CTRL, 1)
    stim.window_start(t0, 0)
    stim.read(t0 + 4, 0x080, 0)
    stim.read(t0 + 8, 0x128, 0)
    stim.write(t0 + 12, 0x080, 1 << 5)
    stim.read(t0 + 16, 0x080, 0)
    stim.write(t0 + 20, ADDR_CTRL, 0)
    stim.window_start(t0 + 30, 1)
    stim.hit(t0 + 40, 0, hit_word(1, 3, 0, 100))
    stim.read(t0 + 41, 0x100, 0)
    stim.hit(t0 + 41, 0, hit_word(1, 4, 0, 100))
    stim.read(t0 + 44, 0x100, 0)
    stim.read(t0 + 45, 0x100, 0)
    stim.read(t0 + 50, 0x008, 0)
    stim.read(t0 + 60, 0x0FC, 0, 1)
    _, result = run(stim, t0 + 3000)
    reads = read_expectations(result["lines"])
    assert reads[(2, 0x008)] == (0x18, 0xFFFFC0FF, 0)  # INIT_BUSY, COMMIT_PENDING
    assert reads[(t0 + 4, 0x080)][0] == 1 << 5 and reads[(t0 + 4, 0x080)][1] >> 5 & 1
    assert reads[(t0 + 8, 0x128)] == (1, 1)
    assert reads[(t0 + 16, 0x080)][0] == 0
    assert reads[(t0 + 41, 0x100)] == (0, 0)  # hit in the first access cycle
    assert reads[(t0 + 44, 0x100)] == (1, 1)  # hits three and two cycles before the first access
    assert reads[(t0 + 45, 0x100)] == (2, 2)
    value, mask, _ = reads[(t0 + 50, 0x008)]
    assert value & mask == (1 << 1 | 1 << 16) & mask  # WINDOW_OPEN, one entry
    assert reads[(t0 + 60, 0x0FC)][1:] == (0, 1)


def test_status_read_in_start_cycle():
    stim = StimWriter()
    t0 = configure(stim, frame=(1, PERIOD, 10, 400))
    stim.window_start(t0, 0)
    stim.read(t0 + 1, 0x008, 0)
    stim.read(t0 + 3, 0x008, 0)
    stim.window_start(t0 + 200, 1)
    stim.read(t0 + 201, 0x008, 0)
    stim.read(t0 + 203, 0x008, 0)
    _, result = run(stim, t0 + 3000)
    reads = read_expectations(result["lines"])
    fields = 1 << 0 | 1 << 1 | 1 << 4 | 0x7 << 16  # PAUSED, WINDOW_OPEN, COMMIT_PENDING, PQ_USED

    # The start that takes the commit, first access in T0 and in T0 + 2
    assert reads[(t0 + 1, 0x008)][0] & fields == 1 << 4
    assert reads[(t0 + 3, 0x008)][0] & fields == 1 << 1 | 1 << 16

    # A start that shares the entry
    assert reads[(t0 + 201, 0x008)][0] & fields == 1 << 16
    assert reads[(t0 + 203, 0x008)][0] & fields == 1 << 1 | 1 << 16
    for key in reads:
        assert reads[key][1] & fields == fields


@pytest.mark.parametrize("offset,undecided", [(-3, False), (-2, True), (-1, True), (0, False)])
def test_weight_flip_during_table_write(offset, undecided):
    stim = StimWriter()
    cycle = stim.writes(START, [(ADDR_TBL_INDEX, 1 << 16 | 5), (ADDR_TBL_DATA, 0x11)])
    done = stim.write(cycle, ADDR_TBL_CMD, 1) - 2
    stim.flip(done + offset, 0, 9, 5)
    engine = run_engine(arith.SMALL, stim.text(done + 400))
    assert bool(engine.weight_undecided) == undecided


def counter_address(name):
    return COUNTER_BASE + 4 * COUNTERS.index(name)


def read_counter(stim, name, cycles):
    for cycle in cycles:
        stim.read(cycle + 1, counter_address(name), 0)


def counter_at(reads, name, first_access):
    return reads[(first_access + 1, counter_address(name))]


def test_window_counters_two_cycles_late():
    stim = StimWriter()
    t0 = configure(stim, frame=(2, PERIOD, 10, 400))
    opened, refused = t0, t0 + 20
    stim.window_start(opened, 0)
    stim.window_start(refused, 1)
    read_counter(stim, "WIN_OPENED", [opened + 1, opened + 2])
    read_counter(stim, "WIN_REFUSED", [refused + 1, refused + 2])
    _, result = run(stim, t0 + 3000)
    reads = read_expectations(result["lines"])
    assert counter_at(reads, "WIN_OPENED", opened + 1) == (0, 0)
    assert counter_at(reads, "WIN_OPENED", opened + 2) == (1, 1)
    assert counter_at(reads, "WIN_REFUSED", refused + 1) == (0, 0)
    assert counter_at(reads, "WIN_REFUSED", refused + 2) == (1, 1)


def test_accepted_three_cycles_late():
    stim = StimWriter()
    t0 = configure(stim, frame=(2, PERIOD, 10, 400))
    stim.window_start(t0, 0)
    hit = t0 + 10
    stim.hit(hit, 0, hit_word(1, 3, 0, 100))
    read_counter(stim, "ACCEPTED", [hit + 2, hit + 3])
    _, result = run(stim, t0 + 3000)
    reads = read_expectations(result["lines"])
    assert counter_at(reads, "ACCEPTED", hit + 2) == (0, 0)
    assert counter_at(reads, "ACCEPTED", hit + 3) == (1, 1)


@pytest.mark.parametrize("counter,offset,later_window", [
    ("REJ_TIMESTAMP", PERIOD + 420, True),
    ("REJ_PARITY", PERIOD + 420, True),
    ("REJ_TIMESTAMP", PERIOD + 420, False),
    ("REJ_TIMESTAMP", PERIOD + 5, True),
    ("REJ_PARITY", 20, False),
])
def test_rejection_two_cycles_after_its_hit(counter, offset, later_window):
    """An ingest rejection of a hit accepted in t is read from a first access in t + 5, inside a
    window and between windows alike."""
    stim = StimWriter()
    t0 = configure(stim, frame=(2, PERIOD, 10, 400))
    stim.window_start(t0, 0)
    hit = t0 + offset
    word = hit_word(5, 1, 0, 100) if counter == "REJ_TIMESTAMP" else hit_word(0, 1, 0, 100, True)
    stim.hit(hit, 0, word)
    if later_window:
        stim.window_start(hit + 100, 1)
    read_counter(stim, counter, [hit + 3, hit + 4, hit + 5, hit + 1000])
    _, result = run(stim, hit + 3000)
    reads = read_expectations(result["lines"])
    assert result["counters"][counter] == 1
    assert counter_at(reads, counter, hit + 4) == (0, 0)
    assert counter_at(reads, counter, hit + 5) == (1, 1)
    assert counter_at(reads, counter, hit + 1000) == (1, 1)


def stalled_stream_stimulus(windows):
    """One-step windows a shortest period apart with tready low, and the record push cycle of
    each window."""
    stim = StimWriter()
    period, delay = PERIOD, 400
    t0 = configure(stim, frame=(1, period, 0, delay))
    stim.tready(0, 0)
    for k in range(windows):
        stim.window_start(t0 + k * period, k)
    push = [t0 + k * period + period + delay + 21 for k in range(windows)]
    return stim, t0, push


def test_record_counters_two_cycles_late():
    stim, t0, push = stalled_stream_stimulus(9)
    read_counter(stim, "RECORDS", [push[0] + 1, push[0] + 2, push[7] + 1, push[7] + 2])
    read_counter(stim, "RECORDS_DROPPED", [push[8] + 1, push[8] + 2])
    _, result = run(stim, t0 + 20000)
    reads = read_expectations(result["lines"])
    assert counter_at(reads, "RECORDS", push[0] + 1) == (0, 0)
    assert counter_at(reads, "RECORDS", push[0] + 2) == (1, 1)
    assert counter_at(reads, "RECORDS", push[7] + 1) == (7, 7)
    assert counter_at(reads, "RECORDS", push[7] + 2) == (8, 8)
    assert counter_at(reads, "RECORDS_DROPPED", push[8] + 1) == (0, 0)
    assert counter_at(reads, "RECORDS_DROPPED", push[8] + 2) == (1, 1)


def overrun_stimulus():
    """One step of three hits over a budget of 20 cycles, and the cycle E in which it ends."""
    stim = StimWriter()
    t0 = configure(stim, frame=(1, PERIOD, 0, 400), extra=[(ADDR_STEP_BUDGET, 20)])
    stim.window_start(t0, 0)
    for k in range(3):
        stim.hit(t0 + 5 + k, 0, hit_word(0, k, 0, 90))
    return stim, t0, t0 + PERIOD + 400 + 21


def test_budget_counters_two_cycles_after_decision():
    """STEP_OVERRUN and STEP_MAX show the budget check of the decision cycle E - 1 from E + 1,
    the set cycle of OVERRUN."""
    stim, t0, end = overrun_stimulus()
    read_counter(stim, "STEP_OVERRUN", [end, end + 1])
    read_counter(stim, "STEP_MAX", [end, end + 1])
    read_irq(stim, [end + 1])
    _, result = run(stim, t0 + 3000)
    reads = read_expectations(result["lines"])
    assert result["steps"][0][3:5] == [end - 21, 21]
    assert counter_at(reads, "STEP_OVERRUN", end) == (0, 0)
    assert counter_at(reads, "STEP_OVERRUN", end + 1) == (1, 1)
    assert counter_at(reads, "STEP_MAX", end) == (0, 0)
    assert counter_at(reads, "STEP_MAX", end + 1) == (21, 21)
    assert irq_bit(reads, end + 1, 7) == 1


def test_step_counters_from_step_start():
    """STEPS may show a step from its start, because no closer cycle is specified."""
    stim = StimWriter()
    t0 = configure(stim, frame=(1, PERIOD, 10, 400))
    stim.window_start(t0, 0)
    start = t0 + PERIOD + 400
    for seen in (start + 2, start + 10, start + 30):
        stim.read(seen + 1, 0x130, 0)
    _, result = run(stim, t0 + 3000)
    reads = read_expectations(result["lines"])
    assert result["steps"][0][3] == start
    assert reads[(start + 3, 0x130)] == (0, 0)
    assert reads[(start + 11, 0x130)] == (0, 1)  # before the decision cycle, start + 17
    assert reads[(start + 31, 0x130)] == (1, 1)


def test_unwritten_rows_read_undefined():
    stim = StimWriter()
    cycle = stim.writes(START, [(ADDR_TBL_INDEX, 1), (ADDR_TBL_DATA, 0x03050608),
                                (ADDR_TBL_CMD, 1), (ADDR_TBL_CMD, 2)])
    stim.read(cycle + 1, ADDR_TBL_DATA, 0x03050608)
    cycle = stim.writes(cycle + 4, [(ADDR_TBL_INDEX, 2), (ADDR_TBL_CMD, 2)])
    stim.read(cycle + 1, ADDR_TBL_DATA, 0)
    cycle = stim.writes(cycle + 4, [(ADDR_TBL_INDEX, 2 << 16 | 5), (ADDR_TBL_CMD, 2)])
    stim.read(cycle + 1, ADDR_TBL_DATA, 0)
    _, result = run(stim, cycle + 100)
    masks = [mask for (_, addr), (_, mask, _) in sorted(read_expectations(result["lines"]).items())]
    # written channel, the mapped and enable bits of an unwritten one, an unwritten neuron
    assert masks == [0x03FFFFFF, 0x03000000, 0]


@pytest.mark.parametrize("small", [True, False])
def test_weight_row_keeps_128_bits(small):
    # Half 1 holds lanes 8 to 15 at both sizes. One flip in it is corrected, two are read as stored.
    words = [0x03050608, 0x11223344, 0x8899AABB, 0xF0E1D2C3]
    stim = StimWriter()
    cycle = stim.writes(START, [(ADDR_TBL_INDEX, 1 << 16 | 5)]
                        + [(ADDR_TBL_DATA + 4 * k, words[k]) for k in range(4)]
                        + [(ADDR_TBL_CMD, 1), (ADDR_TBL_CMD, 2)])
    reads = []
    for flips in ([], [72 + 9], [72 + 40]):
        for bit in flips:
            stim.flip(cycle, 0, bit, 5)
        cycle = stim.write(cycle + 1, ADDR_TBL_CMD, 2)
        for k in range(4):
            reads.append(cycle + 1)
            cycle = stim.read(cycle + 1, ADDR_TBL_DATA + 4 * k, 0)
    _, result = run(stim, cycle + 100, small)
    expected = read_expectations(result["lines"])
    seen = [expected[(cycle, ADDR_TBL_DATA + 4 * (n % 4))][:2] for n, cycle in enumerate(reads)]
    stored = words[:2] + [words[2] ^ 1 << 9, words[3] ^ 1 << 8]
    assert seen == [(word, 0xFFFFFFFF) for word in words * 2 + stored]


# ==========================================================================
# WEIGHT ERRORS, READOUT MODES AND TRIGGER TIMING
# ==========================================================================
def irq_bit(reads, first_access, bit):
    """Expected value of one IRQ_STATUS bit for a read with its first access in the cycle, or
    None when the model leaves it out."""
    value, mask, _ = reads[(first_access + 1, 0x080)]
    if not mask >> bit & 1:
        return None
    return value >> bit & 1


def read_irq(stim, cycles):
    for cycle in cycles:
        stim.read(cycle + 1, 0x080, 0)


def test_irq_refused_start_set_and_clear():
    stim = StimWriter()
    t0 = configure(stim, frame=(2, PERIOD, 10, 400))
    stim.window_start(t0, 0)
    refused = [t0 + 10, t0 + 40, t0 + 60]
    for number, cycle in enumerate(refused):
        stim.window_start(cycle, 1 + number)
    stim.write(t0 + 30, 0x080, 1 << 5)  # well after the first set cycle
    stim.write(refused[1] + 1, 0x080, 1 << 5)  # one cycle before the second set cycle
    stim.write(refused[2] + 2, 0x080, 1 << 5)  # in the third set cycle
    read_irq(stim, [refused[0] + 1, refused[0] + 2, t0 + 30, t0 + 31, refused[1] + 2,
                    refused[1] + 3, refused[2] + 2, refused[2] + 3])
    _, result = run(stim, t0 + 3000)
    reads = read_expectations(result["lines"])
    assert irq_bit(reads, refused[0] + 1, 5) == 0
    assert irq_bit(reads, refused[0] + 2, 5) == 1
    assert irq_bit(reads, t0 + 30, 5) == 1
    assert irq_bit(reads, t0 + 31, 5) == 0
    assert irq_bit(reads, refused[1] + 2, 5) == 1  # the event of c + 1 wins over the clear
    assert irq_bit(reads, refused[1] + 3, 5) == 1
    assert irq_bit(reads, refused[2] + 2, 5) == 1
    assert irq_bit(reads, refused[2] + 3, 5) == 0  # an event set in c is cleared


def test_irq_overrun_after_end():
    stim, t0, end = overrun_stimulus()
    read_irq(stim, [end, end + 1])
    _, result = run(stim, t0 + 3000)
    reads = read_expectations(result["lines"])
    assert result["counters"]["STEP_OVERRUN"] == 1
    assert irq_bit(reads, end, 7) == 0 and irq_bit(reads, end + 1, 7) == 1


def test_irq_record_and_drop_after_push():
    stim, t0, push = stalled_stream_stimulus(9)
    read_irq(stim, [push[0] + 1, push[0] + 2, push[8] + 1, push[8] + 2])
    _, result = run(stim, t0 + 20000)
    reads = read_expectations(result["lines"])
    assert result["counters"]["RECORDS_DROPPED"] == 1
    assert irq_bit(reads, push[0] + 1, 10) == 0 and irq_bit(reads, push[0] + 2, 10) == 1
    assert irq_bit(reads, push[8] + 1, 2) == 0 and irq_bit(reads, push[8] + 2, 2) == 1
    assert irq_bit(reads, push[8] + 2, 8) == 0


def weight_error_stimulus():
    """Three weight bit flips ahead of a window with one input event."""
    stim = StimWriter()
    cycle = stim.writes(START, [(ADDR_TBL_INDEX, 1 << 16 | 3), (ADDR_TBL_DATA, 0x10),
                                (ADDR_TBL_CMD, 1)])
    cycle = configure(stim, frame=(2, PERIOD, 10, 400), cycle=cycle)
    stim.flip(cycle - 5, 0, 3, 3)
    stim.flip(cycle - 4, 0, 60, 3)
    stim.flip(cycle - 3, 1, 100, 3)
    stim.window_start(cycle, 0)
    stim.hit(cycle + 3, 0, hit_word(0, 3, 0, 255))
    return stim, cycle


def test_irq_weight_errors_after_bus_cycle():
    stim, cycle = weight_error_stimulus()
    bus = cycle + PERIOD + 400 + 3
    read_irq(stim, [bus + 4, bus + 5])
    _, result = run(stim, cycle + 3000)
    reads = read_expectations(result["lines"])
    for bit in (0, 11):
        assert irq_bit(reads, bus + 4, bit) == 0 and irq_bit(reads, bus + 5, bit) == 1


def test_weight_error_counters_from_set_cycle():
    """SEC_CORRECTED and DED show a datapath read from its set cycle t + 5, one per half row of
    every core. The readout event of step 0 reads W3 in core 1 and Wrec in core 0 in S + 15."""
    stim = StimWriter()
    cycle = chain_weights(stim, START)
    cycle = configure(stim, frame=(2, PERIOD, 10, 400), cycle=cycle,
                      extra=[(ADDR_L1_CFG, 0), (ADDR_L2_CFG, 0xC0 | 1 << 12)])
    flips = [(1, 100, 3), (0, 5, 16), (1, 5, 16), (1, 80, 16), (0, 80, 24), (0, 90, 24)]
    for number, (core, bit, row) in enumerate(flips):
        stim.flip(cycle - 10 + number, core, bit, row)
    stim.window_start(cycle, 0)
    stim.hit(cycle + 3, 0, hit_word(0, 3, 0, 255))
    start = cycle + PERIOD + 400
    sec = {start + 7: 0, start + 8: 1, start + 13: 1, start + 14: 2, start + 19: 2,
           start + 20: 4}
    ded = {start + 19: 0, start + 20: 1}
    read_counter(stim, "SEC_CORRECTED", sec)
    read_counter(stim, "DED", ded)
    _, result = run(stim, cycle + 3000)
    reads = read_expectations(result["lines"])
    assert result["steps"][0][3:5] == [start, 21]
    for first_access, value in sec.items():
        assert counter_at(reads, "SEC_CORRECTED", first_access) == (value, value)
    for first_access, value in ded.items():
        assert counter_at(reads, "DED", first_access) == (value, value)
    assert result["counters"]["SEC_CORRECTED"] == 4 and result["counters"]["DED"] == 1
    assert record_field(result["records"][0], 61, 1) == 1


def test_irq_late_trigger_after_issue():
    stim, cycle = trigger_chain_stimulus(4, 10)
    issue = cycle + PERIOD + 400 + 21 + 3
    read_irq(stim, [issue + 1, issue + 2])
    _, result = run(stim, cycle + 5000)
    reads = read_expectations(result["lines"])
    assert result["triggers"] == [issue]
    assert irq_bit(reads, issue + 1, 3) == 0 and irq_bit(reads, issue + 2, 3) == 1


def test_trigger_counters_two_cycles_after_issue():
    stim, cycle = trigger_chain_stimulus(4, 10)
    issue = cycle + PERIOD + 400 + 21 + 3
    read_counter(stim, "TRIGGERS", [issue + 1, issue + 2])
    read_counter(stim, "TRIG_LATE", [issue + 1, issue + 2])
    _, result = run(stim, cycle + 5000)
    reads = read_expectations(result["lines"])
    assert result["triggers"] == [issue]
    assert counter_at(reads, "TRIGGERS", issue + 1) == (0, 0)
    assert counter_at(reads, "TRIGGERS", issue + 2) == (1, 1)
    assert counter_at(reads, "TRIG_LATE", issue + 1) == (0, 0)
    assert counter_at(reads, "TRIG_LATE", issue + 2) == (1, 1)


def test_late_trigger_counted_at_issue_not_arrival():
    """The second window's trigger is late on arrival but queues behind the first one's long
    TRIG_LATENCY, so TRIG_LATE follows its issue, like interrupt status TRIG_LATE."""
    stim, cycle = trigger_chain_stimulus(1, 1000)
    stim.writes(cycle + 4, [(ADDR_TRIG_LATENCY, 10), (ADDR_COMMIT, 1)])
    second = cycle + PERIOD + 4
    stim.window_start(second, 1)
    stim.hit(second + 3, 0, hit_word(1, 3, 0, 255))
    first_issue = cycle + PERIOD + 1000
    issue = first_issue + 1
    read_counter(stim, "TRIG_LATE", [issue - 40, issue + 1, issue + 2])
    read_counter(stim, "TRIGGERS", [issue + 1, issue + 2])
    _, result = run(stim, cycle + 5000)
    reads = read_expectations(result["lines"])
    step = result["steps"][1]
    assert step[3] + step[4] + 3 < issue - 40  # arrival
    assert result["triggers"] == [first_issue, issue]
    assert result["counters"]["TRIG_LATE"] == 1
    assert counter_at(reads, "TRIG_LATE", issue - 40) == (0, 0)
    assert counter_at(reads, "TRIG_LATE", issue + 1) == (0, 0)
    assert counter_at(reads, "TRIG_LATE", issue + 2) == (1, 1)
    assert counter_at(reads, "TRIGGERS", issue + 1) == (1, 1)
    assert counter_at(reads, "TRIGGERS", issue + 2) == (2, 2)


def test_irq_parity_after_layer1_compare():
    stim = StimWriter()
    t0 = configure(stim, frame=(2, PERIOD, 10, 400))
    stim.window_start(t0, 0)
    start = t0 + 2 * PERIOD + 400
    stim.add(start - 10, "MFLIP %d 7 0 0" % (start - 10))
    read_irq(stim, [start + 8, start + 9])
    _, result = run(stim, t0 + 3000, small=False)
    reads = read_expectations(result["lines"])
    assert result["steps"][1][3] == start
    assert irq_bit(reads, start + 8, 1) == 0 and irq_bit(reads, start + 9, 1) == 1


def membrane_flip_stimulus(flips):
    """Two windows of two steps. Step 1 of window 0 has three input events, so it starts in S,
    compares layer 1 in S + 9, layer 2 in S + 14 and ends in S + 21. Step 0 of window 1 starts
    in S + 72 and compares layer 1 in S + 78."""
    stim = StimWriter()
    t0 = configure(stim, frame=(2, PERIOD, 10, 400))
    stim.window_start(t0, 0)
    stim.window_start(t0 + 2 * PERIOD, 1)
    for channel in range(3):
        stim.hit(t0 + PERIOD + 5 + channel, 0, hit_word(0, channel, 1, 90))
    start = t0 + 2 * PERIOD + 400
    for offset, core, slot, bit in flips:
        stim.add(start + offset, "MFLIP %d %d %d %d" % (start + offset, core, slot, bit))
    return stim, t0, start


# Poisoned flag of windows 0 and 1 for each outcome of a flip
FLIP_POISONED = {"F": [1, 0], "lost": [0, 0], "N": [0, 1]}


def check_flip_outcome(engine, result, start, offset, core, outcome):
    poisoned = FLIP_POISONED[outcome]
    assert [record_field(record, 61, 1) for record in result["records"]] == poisoned
    assert result["counters"].get("PARITY_ERRORS", 0) == sum(poisoned)
    assert engine.membrane_lost == ([(start + offset, core, 1)] if outcome == "lost" else [])
    return poisoned


@pytest.mark.parametrize("offset,outcome", [
    (-1, "F"),  # before the start
    (0, "F"),  # in the start cycle
    (8, "F"),  # in f - 1
    (9, "lost"),  # in the compare cycle f
    (12, "lost"),  # in f + 3
    (15, "lost"),  # in f + 6
    (16, "N"),  # in the write-back cycle f + 7
    (21, "N"),  # in the end cycle
])
def test_membrane_flip_in_layer1_core(offset, outcome):
    stim, t0, start = membrane_flip_stimulus([(offset, 7, 0, 0)])
    compares = [start + 9, start + PERIOD + 6]
    read_irq(stim, [compare + delta for compare in compares for delta in (2, 3)])
    engine, result = run(stim, t0 + 3000, small=False)
    steps = result["steps"]
    assert steps[1][3:5] == [start, 21] and steps[2][3:5] == [start + PERIOD, 18]
    poisoned = check_flip_outcome(engine, result, start, offset, 7, outcome)
    set_cycle = compares[poisoned.index(1)] + 3 if any(poisoned) else None
    reads = read_expectations(result["lines"])
    for compare in compares:
        for first_access in (compare + 2, compare + 3):
            assert irq_bit(reads, first_access, 1) == int(
                set_cycle is not None and first_access >= set_cycle)


@pytest.mark.parametrize("small,core,offset,outcome", [
    (False, 0, 8, "F"),
    (False, 0, 14, "lost"),  # layer 2 compare
    (False, 0, 15, "lost"),  # layer 1 write-back less one
    (False, 0, 21, "N"),  # layer 2 write-back
    (True, 0, 8, "F"),
    (True, 0, 14, "lost"),
    (True, 0, 15, "lost"),
    (True, 0, 21, "N"),
    (False, 4, 8, "F"),
    (False, 4, 26, "N"),  # readout write-back
])
def test_membrane_flip_in_two_layer_core(small, core, offset, outcome):
    stim, t0, start = membrane_flip_stimulus([(offset, core, 0, 0)])
    engine, result = run(stim, t0 + 3000, small=small)
    assert result["steps"][1][3:5] == [start, 21]
    check_flip_outcome(engine, result, start, offset, core, outcome)
    assert not engine.membrane_undecided


# Row 1 of core 0 holds layer 2, compared in S + 14, and row 1 of the readout core the classes,
# compared in S + 19
@pytest.mark.parametrize("small,core,offset,outcome", [
    (False, 0, 9, "F"),  # in the layer 1 compare
    (False, 0, 13, "F"),
    (False, 0, 14, "lost"),
    (False, 0, 20, "lost"),
    (False, 0, 21, "N"),
    (True, 0, 13, "F"),
    (True, 0, 14, "lost"),
    (False, 4, 12, "F"),
    (False, 4, 18, "F"),
    (False, 4, 19, "lost"),
    (False, 4, 26, "N"),
    (True, 1, 18, "F"),
    (True, 1, 26, "N"),
])
def test_membrane_flip_of_second_row(small, core, offset, outcome):
    stim, t0, start = membrane_flip_stimulus([(offset, core, 1, 0)])
    reader = start + (14 if core == 0 else 19)
    read_irq(stim, [reader + 2, reader + 3])
    engine, result = run(stim, t0 + 3000, small=small)
    assert result["steps"][1][3:5] == [start, 21]
    check_flip_outcome(engine, result, start, offset, core, outcome)
    assert not engine.membrane_undecided
    reads = read_expectations(result["lines"])
    assert irq_bit(reads, reader + 2, 1) == 0
    assert irq_bit(reads, reader + 3, 1) == int(outcome == "F")


def test_membrane_flip_lost_after_read_flip():
    stim, t0, start = membrane_flip_stimulus([(-10, 7, 0, 0), (12, 7, 0, 0)])
    engine, result = run(stim, t0 + 3000, small=False)
    assert [record_field(record, 61, 1) for record in result["records"]] == [1, 0]
    assert result["counters"]["PARITY_ERRORS"] == 1
    assert engine.membrane_lost == [(start + 12, 7, 1)]


def spike_bit(result, gsn, layer, neuron):
    line = next(line for line in result["lines"] if line.startswith("SPK %d %s " % (gsn, layer)))
    return int(line.split()[3], 16) >> neuron & 1


def test_membrane_flips_of_one_word():
    # Bit 14 and the parity bit of lane 0 leave the word even, so m = 16384 spikes unreported
    stim, t0, _ = membrane_flip_stimulus([(-20, 7, 0, 14), (-10, 7, 0, 16)])
    engine, result = run(stim, t0 + 3000, small=False)
    assert result["counters"].get("PARITY_ERRORS", 0) == 0
    assert not any(record_field(record, 61, 1) for record in result["records"])
    assert not engine.membrane_undecided
    assert spike_bit(result, 1, "L1", 112) == 1


@pytest.mark.parametrize("flips,errors", [
    ([(-10, 7, 0, 0), (-5, 7, 0, 17 * 9 + 3)], 1),  # two lanes of core 7
    ([(-10, 7, 0, 0), (-10, 5, 0, 16)], 2),  # two cores
    ([(-10, 0, 0, 0), (12, 0, 1, 5)], 2),  # both rows of core 0, the second between the compares
    ([(-10, 0, 0, 0), (-8, 0, 0, 0)], 0),  # one bit twice
])
def test_membrane_parity_errors_per_compare(flips, errors):
    stim, t0, _ = membrane_flip_stimulus(flips)
    _, result = run(stim, t0 + 3000, small=False)
    assert result["counters"].get("PARITY_ERRORS", 0) == errors
    assert [record_field(record, 61, 1) for record in result["records"]] == [int(errors > 0), 0]


def test_membrane_flip_used_as_read():
    # Layer 1 lane 2 of core 7 reads m = 16384 and spikes, class 3 reads 16384 and wins argmax
    stim, t0, _ = membrane_flip_stimulus([(-10, 7, 0, 17 * 2 + 14), (15, 4, 1, 17 * 3 + 14)])
    _, result = run(stim, t0 + 3000, small=False)
    assert spike_bit(result, 1, "L1", 114) == 1
    assert result["counters"]["PARITY_ERRORS"] == 2
    record = result["records"][0]
    assert record_field(record, 61, 1) == 1 and record_field(record, 56, 1) == 1
    assert record_field(record, 0, 16) == 3
    assert record_field(result["records"][1], 61, 1) == 0


def test_layer1_spike_vector_128_bits():
    stim = StimWriter()
    cycle = START
    # weight 0x7F from input 0 to layer 1 neurons 0 (core 0), 64 (core 4) and 127 (core 7 lane 15)
    for core, words in ((0, (0x7F, 0, 0, 0)), (4, (0x7F, 0, 0, 0)), (7, (0, 0, 0, 0x7F << 24))):
        data = [(ADDR_TBL_DATA + 4 * k, word) for k, word in enumerate(words)]
        cycle = stim.writes(cycle, [(ADDR_TBL_INDEX, 1 << 16 | core * 512)] + data
                            + [(ADDR_TBL_CMD, 1)])
    cycle = configure(stim, frame=(2, 96, 10, 400), cycle=cycle)
    stim.window_start(cycle, 0)
    stim.hit(cycle + 3, 0, hit_word(0, 0, 0, 255))
    _, result = run(stim, cycle + 3000, small=False)
    line = next(line for line in result["lines"] if line.startswith("SPK 0 L1"))
    assert line.split()[3] == "%032x" % (1 << 127 | 1 << 64 | 1)


def chain_weights(stim, cycle):
    """Input 3 drives layer 1 neuron 0, then layer 2 neuron 0, then class 2."""
    rows = [(0, 3, 0x40), (0, 16, 0x20), (1, 16, 0x20 << 16)]
    for core, row, data in rows:
        cycle = stim.writes(cycle, [(ADDR_TBL_INDEX, 1 << 16 | core * 512 + row),
                                    (ADDR_TBL_DATA, data), (ADDR_TBL_CMD, 1)])
    return cycle


def trigger_chain_stimulus(length, latency):
    """The chained weights under first-to-threshold, and one full-scale hit on channel 3 in
    window 0."""
    stim = StimWriter()
    cycle = chain_weights(stim, START)
    cycle = configure(stim, frame=(length, PERIOD, 10, 400), cycle=cycle, extra=[
        (ADDR_RO_CFG, 0xC0 | 1 << 13), (ADDR_CLASS_THR, 0x800), (ADDR_TRIG_LATENCY, latency)])
    stim.window_start(cycle, 0)
    stim.hit(cycle + 3, 0, hit_word(0, 3, 0, 255))
    return stim, cycle


def test_double_and_single_bit_errors():
    stim, cycle = weight_error_stimulus()
    _, result = run(stim, cycle + 3000)
    counters = result["counters"]
    assert counters["DED"] == 1 and counters["SEC_CORRECTED"] == 1
    mem_line = next(line for line in result["lines"] if line.startswith("MEM 0 L1"))
    assert mem_line.split()[3] == "0000"
    assert record_field(result["records"][0], 61, 1) == 1


@pytest.mark.parametrize("latency,late", [(10, True), (1000, False)])
def test_first_to_threshold_early_trigger(latency, late):
    stim, cycle = trigger_chain_stimulus(4, latency)
    _, result = run(stim, cycle + 5000)
    first = result["steps"][0]
    assert first[6:9] == [1, 1, 1] and first[4] == 21
    arrival = first[3] + first[4] + 3
    due = cycle + PERIOD + latency
    assert result["triggers"] == [max(arrival, due)]
    record = result["records"][0]
    assert record_field(record, 0, 16) == 2 and record_field(record, 16, 8) == 0
    assert record_field(record, 56, 4) == (0b0111 | int(late) << 3)
    assert result["counters"]["TRIG_LATE"] == int(late)


def test_spike_count_readout():
    stim = StimWriter()
    cycle = chain_weights(stim, START)
    cycle = configure(stim, frame=(3, PERIOD, 10, 400), cycle=cycle, extra=[
        (ADDR_RO_CFG, 0xC0 | 1 << 12 | 2 << 13), (ADDR_CLASS_THR, 2)])
    stim.window_start(cycle, 0)
    stim.hit(cycle + 3, 0, hit_word(0, 3, 0, 255))
    stim.hit(cycle + PERIOD + 3, 0, hit_word(0, 3, 1, 255))
    _, result = run(stim, cycle + 5000)
    readout = [line.split()[2:] for line in result["lines"] if line.startswith("RO ")]
    # Layer 1 keeps 4011 after step 1, so the chain fires again in step 2 without input
    assert [values[2] for values in readout] == ["0001", "0002", "0003"]
    record = result["records"][0]
    assert record_field(record, 0, 16) == 2 and record_field(record, 56, 1) == 1


def test_random_traffic_conserves_hits():
    rng = np.random.default_rng(5)
    stim = StimWriter()
    t0 = configure(stim, frame=(6, PERIOD, 40, 400), extra=[(ADDR_MASK_CFG, 6 | 2 << 8 | 4 << 16)])
    for number in range(4):
        start = t0 + number * 6 * PERIOD
        stim.window_start(start, number)
        for port in range(2):
            for cycle in range(start + 1, start + 6 * PERIOD + 40):
                if rng.random() < 0.3:
                    step = min((cycle - start) // PERIOD + int(rng.integers(-1, 2)), 7)
                    channel = port * 8 + int(rng.integers(8))
                    stim.hit(cycle, port, hit_word(number - int(rng.random() < 0.05), channel,
                                                   max(step, 0), int(rng.integers(256)),
                                                   bad_parity=rng.random() < 0.02))
    _, result = run(stim, t0 + 20000)
    counters = result["counters"]
    assert counters["ACCEPTED"] > 500 and counters["REJ_TIMESTAMP"] > 0
    assert conserved(counters)
    assert len(result["records"]) == 4


def test_eos_at_step_boundary():
    stim = StimWriter()
    t0 = configure(stim, frame=(2, PERIOD, 0, 400))
    stim.window_start(t0, 0)
    stim.eos(t0 + PERIOD)  # first cycle of step 1
    stim.eos(t0 + 2 * PERIOD)  # window already closed
    _, result = run(stim, t0 + 4000)
    assert [step[2] for step in result["steps"]] == [0, 1]
    assert record_field(result["records"][0], 62, 1) == 1


# ==========================================================================
# FULL DESCRIPTOR QUEUE
# ==========================================================================
def release_drop_stimulus(delay_a, steps_a=24, period_a=187, steps_b=64, drained=True):
    """Window A at RELEASE_DELAY delay_a, then window B at P = 72 and RELEASE_DELAY 160, with
    one hit per step, at the small size. B's steps wait for A's last release."""
    stim = StimWriter()
    t0 = configure(stim, frame=(steps_a, period_a, 10, delay_a), channels=8)
    stim.window_start(t0, 0)
    stim.writes(t0 + 10, [(ADDR_WIN_LENGTH, steps_b), (ADDR_STEP_PERIOD, PERIOD),
                          (ADDR_RELEASE_DELAY, 160), (ADDR_COMMIT, 1)])
    start_b = t0 + steps_a * period_a
    stim.window_start(start_b, 1)
    for step in range(steps_a):
        stim.hit(t0 + step * period_a + 2, 0, hit_word(0, step % 8, step, 90))
    for step in range(steps_b):
        stim.hit(start_b + step * PERIOD + 2, 1, hit_word(1, step % 8, step, 90))
    end = start_b + steps_b * PERIOD + delay_a + 2000
    if drained:
        stim.read(end, 0x130, steps_a + steps_b)
        stim.window_start(end + 100, 2)
        stim.hit(end + 105, 0, hit_word(2, 3, 0, 90))
        end += 100 + steps_b * PERIOD + 2000
    return stim, end


def test_descriptor_queue_within_depth(tmp_path):
    stim, end = release_drop_stimulus(22 * PERIOD, period_a=PERIOD, drained=False)
    stim.save(tmp_path / "stim.log", end)
    assert main([str(tmp_path / "stim.log"), str(tmp_path / "expect.log"), "--small"]) == 0
    lines = (tmp_path / "expect.log").read_text().splitlines()
    assert not any(line.startswith("SKIP") for line in lines)
    assert "CNT RELEASE_MISS 0" in lines and "CNT STEPS 88" in lines


def test_descriptor_queue_full_resynchronised(tmp_path, capsys):
    stim, end = release_drop_stimulus(4095)
    engine = run_engine(arith.SMALL, stim.text(end))
    held, cycle = engine.desc_overflow()
    assert held == 32 and not engine.pool_overflow()
    stim.save(tmp_path / "stim.log", end)
    assert main([str(tmp_path / "stim.log"), str(tmp_path / "expect.log"), "--small"]) == 0
    assert "full descriptor queue possible" in capsys.readouterr().err
    lines = (tmp_path / "expect.log").read_text().splitlines()
    skip = next(line.split() for line in lines if line.startswith("SKIP "))
    first, last = int(skip[1]), int(skip[2])
    assert engine.steps[first].run_start >= engine.hold_onset() > engine.steps[first - 1].run_start
    assert last == 24 + 64 - 1
    steps = [int(line.split()[1]) for line in lines if line.startswith("STEP ")]
    assert steps == list(range(first)) + list(range(88, 88 + 64))
    names = [line.split()[1] for line in lines if line.startswith("CNT ")]
    assert "BINNED+SHED" in names and "RELEASE_MISS" not in names and "STEPS" in names
    records = [line.split() for line in lines if line.startswith("REC ")]
    assert [len(record) for record in records] == [4, 4, 3]


def test_descriptor_queue_full_needs_drained_read(tmp_path, capsys):
    stim, end = release_drop_stimulus(4095, drained=False)
    stim.save(tmp_path / "stim.log", end)
    assert main([str(tmp_path / "stim.log"), str(tmp_path / "expect.log"), "--small"]) == 4
    assert "descriptor queue can hold 32 steps" in capsys.readouterr().err


# ==========================================================================
# INGEST FIFO BACKLOG
# ==========================================================================
def fifo_stimulus(hits, steps=8, delay=None, until_seal=False, resync=False):
    """Port 0 sends the given number of hits in every step at one per cycle, from the first
    cycle of the step or up to the cycle before its timer seal, at the small size with
    HIT_LATENCY 10 and the RELEASE_DELAY minimum unless delay is given."""
    latency = 10
    minimum = min_release_delay(arith.SMALL, latency)
    stim = StimWriter()
    t0 = configure(stim, frame=(steps, PERIOD, latency, minimum if delay is None else delay))
    stim.window_start(t0, 0)
    for step in range(steps):
        if until_seal:
            first = t0 + (step + 1) * PERIOD + latency - hits
        else:
            first = max(t0 + step * PERIOD, t0 + 1)
        for k in range(hits):
            stim.hit(first + k, 0, hit_word(0, k % 8, step, 60 + k // 8))
    end = t0 + steps * PERIOD + 3000
    if resync:
        stim.read(end, 0x130, steps)
        stim.window_start(end + 100, 1)
        for step in range(2):
            stim.hit(end + 100 + step * PERIOD + 2, 0, hit_word(1, 3, step, 90))
        end += 100 + steps * PERIOD + 3000
    return stim, end, minimum


def model_lines(tmp_path, stim, end):
    stim.save(tmp_path / "stim.log", end)
    assert main([str(tmp_path / "stim.log"), str(tmp_path / "expect.log"), "--small"]) == 0
    return (tmp_path / "expect.log").read_text().splitlines()


# P - 5 hits per step from the first cycle keep the FIFO empty at every seal
def test_fifo_backlog_within_rate(tmp_path):
    stim, end, _ = fifo_stimulus(PERIOD - 5)
    engine = run_engine(arith.SMALL, stim.text(end))
    assert set(engine.fifo_backlog(engine.ports[0]).values()) == {0}
    assert engine.fifo_risk() == []
    lines = model_lines(tmp_path, stim, end)
    assert not any(line.startswith("SKIP") for line in lines)
    assert "CNT RELEASE_MISS 0" in lines
    assert len([line for line in lines if line.startswith("STEP ")]) == 8


# One hit more delays the intake by one more cycle per step, and a hit seal counts the hits
# still waiting at the timer seal, HIT_LATENCY later
def test_fifo_backlog_one_above_rate():
    stim, end, _ = fifo_stimulus(PERIOD - 4, steps=24)
    engine = run_engine(arith.SMALL, stim.text(end))
    backlog = engine.fifo_backlog(engine.ports[0])
    assert [backlog[gsn] for gsn in range(24)] == [0] * 11 + list(range(1, 14))
    assert engine.fifo_risk() == [(21, 0, 11, 10), (22, 0, 12, 10), (23, 0, 13, 10)]


# Hits up to the cycle before the timer seal leave five more waiting at every seal, up to the
# FIFO's 16, on top of the two still in the ingest checks
def test_fifo_backlog_up_to_seal(tmp_path, capsys):
    stim, end, _ = fifo_stimulus(PERIOD, until_seal=True)
    engine = run_engine(arith.SMALL, stim.text(end))
    backlog = engine.fifo_backlog(engine.ports[0])
    assert [backlog[gsn] for gsn in range(8)] == [2, 7, 12, 16, 16, 16, 16, 16]
    assert engine.fifo_risk()[0] == (2, 0, 12, 10)
    lines = model_lines(tmp_path, stim, end)
    steps = [int(line.split()[1]) for line in lines if line.startswith("STEP ")]
    assert steps == [0, 1] and "SKIP 2 7" in lines
    assert "CNTRANGE RELEASE_MISS 0 6" in lines
    assert not any(line.startswith("CNT RELEASE_MISS") for line in lines)
    err = capsys.readouterr().err
    assert "ingest FIFO backlog from cycle" in err
    assert "12 hits waiting in its ingest FIFO at the seal of GSN 2, 10 covered" in err


# Each cycle above the minimum covers one more waiting hit, and six cover a full FIFO
@pytest.mark.parametrize("above,first", [(1, 2), (2, 3), (5, 3), (6, None)])
def test_fifo_backlog_margin_above_minimum(above, first):
    _, _, minimum = fifo_stimulus(PERIOD, until_seal=True)
    stim, end, _ = fifo_stimulus(PERIOD, until_seal=True, delay=minimum + above)
    engine = run_engine(arith.SMALL, stim.text(end))
    risky = engine.fifo_risk()
    assert (risky[0][0] if risky else None) == first


# A window whose hits run up to the seal, then a drained STEPS read: the next window is
# checked in full again
def test_fifo_backlog_resynchronised(tmp_path):
    stim, end, _ = fifo_stimulus(PERIOD, until_seal=True, resync=True)
    lines = model_lines(tmp_path, stim, end)
    steps = [int(line.split()[1]) for line in lines if line.startswith("STEP ")]
    assert steps == [0, 1] + list(range(8, 16)) and "SKIP 2 7" in lines
    records = [line.split() for line in lines if line.startswith("REC ")]
    assert [len(record) for record in records] == [4, 3]


# A window below its minimum is already checked in part, and the backlog adds nothing to it
def test_fifo_backlog_below_minimum_not_listed():
    _, _, minimum = fifo_stimulus(PERIOD, until_seal=True)
    stim, end, _ = fifo_stimulus(PERIOD, until_seal=True, delay=minimum - 1)
    engine = run_engine(arith.SMALL, stim.text(end))
    assert engine.fifo_risk() == []
    assert engine.release_region()["first"] == 0
