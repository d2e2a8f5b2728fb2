import random

import pytest

from model import records as rec
from model import trace, trim


def test_noiseless_oscillator_reaches_the_target():
    rng = random.Random(1)
    for _ in range(200):
        oscillator = trim.Oscillator(
            base=rng.uniform(400, 800),
            coarse_step=rng.uniform(25, 45),
            fine_step=rng.uniform(0.8, 1.5),
            temp_step=rng.uniform(2, 4),
            temp_offset=rng.uniform(-20, 20),
        )
        target = rng.randint(900, 1300)
        table = oscillator.table()
        # the fuse code lies near the table code, so the temperature step stays within the fine range
        fuse_temp = min(15, max(0, table[0] + rng.randint(-2, 2)))
        result = trim.run_trim(oscillator, target, oscillator.reciprocal(), 2, table, fuse_temp)
        assert result.passed, result
        assert result.windows == trim.TRIM_WINDOWS == 30
        assert abs(result.median - target) <= 2
        assert result.temp == table[result.coarse]
        assert result.median == oscillator(result.coarse, result.fine, result.temp)


def test_coarse_search_keeps_bits_at_or_below_target():
    oscillator = trim.Oscillator(base=600, coarse_step=40, fine_step=1)
    seen = []

    def count(coarse, fine, temp):
        seen.append((coarse, fine, temp))
        return oscillator(coarse, fine, temp)

    result = trim.run_trim(count, 1000, 4096, 1, [8] * 32, 5)
    # 600 + 40 c - 18 <= 1000 for c at most 10: the search keeps 8 and 2
    coarse_trials = [entry[0] for entry in seen[:15:3]]
    assert coarse_trials == [16, 8, 12, 10, 11]
    assert all(entry[1:] == (64, 5) for entry in seen[:15])
    assert result.coarse == 10 and result.temp == 8
    assert result.passed and result.median == 1000


def test_fine_move_rounds_and_clamps():
    assert trim.fine_move(1000, 990, 4096) == 10
    assert trim.fine_move(1000, 1010, 4096) == -10
    assert trim.fine_move(1000, 999, 2048) == 1
    assert trim.fine_move(1000, 1001, 2048) == 0
    oscillator = trim.Oscillator(base=100, coarse_step=1, fine_step=1)
    result = trim.run_trim(oscillator, 5000, 4096, 5, [8] * 32, 8)
    assert result.fine == 127 and not result.passed and result.cause == rec.CAUSE_TOLERANCE


def test_invalid_window_ends_the_trim():
    calls = []

    def count(coarse, fine, temp):
        calls.append(coarse)
        return None if len(calls) == 17 else 1000

    result = trim.run_trim(count, 1000, 4096, 3, [2] * 32, 1)
    assert not result.passed and result.cause == rec.CAUSE_INVALID_WINDOW
    assert result.windows == 17
    assert result.temp == 2


def test_noisy_trim_meets_the_target():
    # 1,024 counts per window, noise of 3 counts and 2% outliers; 95% of 40 runs within 0.5%
    good = 0
    for seed in range(40):
        rng = random.Random(seed)
        oscillator = trim.Oscillator(
            base=rng.uniform(500, 700),
            coarse_step=rng.uniform(30, 40),
            fine_step=1.0,
            temp_offset=rng.uniform(-10, 10),
            noise=3,
            outlier_rate=0.02,
            seed=seed,
        )
        target = 1024
        result = trim.run_trim(oscillator, target, oscillator.reciprocal(), 5, oscillator.table(), 8)
        error = abs(oscillator.ideal(result.coarse, result.fine, result.temp) - target)
        if result.windows <= 32 and error <= 0.005 * target:
            good += 1
    assert good >= 38


def test_detail():
    result = trim.TrimResult(True, 0, 17, 70, 9, 1023, 30)
    assert rec.OSC_DETAIL.unpack(result.detail()) == {"coarse": 17, "fine": 70, "temp": 9, "count": 1023,
                                                      "windows": 30}


def trace_windows(counts):
    queue = list(counts)

    def count(source, index):
        expected_source, value = queue.pop(0)
        assert source == expected_source
        return value

    return count, queue


def test_trace_passes_through_single_outliers():
    osc = [1000, 1400, 1001, 999, 1002]
    pll = [800, 801, 500, 799, 800]
    count, queue = trace_windows([(trace.OSC, c) for c in osc] + [(trace.PLL, c) for c in pll])
    result = trace.run_trace(count, 5, (990, 1010), (790, 810))
    assert (result.status(), result.cause, result.count, result.windows) == (rec.DONE_PASS, rec.CAUSE_NONE, 799, 10)
    assert not queue


def test_trace_limit_and_invalid_window():
    count, _ = trace_windows([(trace.OSC, c) for c in (1000, 1300, 1290, 1000)])
    result = trace.run_trace(count, 4, (990, 1010), (0, 10))
    assert (result.passed, result.cause, result.count, result.windows) == (False, rec.CAUSE_LIMIT, 1290, 3)

    windows = [(trace.OSC, 1000)] * 3 + [(trace.PLL, 800), (trace.PLL, None)]
    count, _ = trace_windows(windows)
    result = trace.run_trace(count, 1, (990, 1010), (790, 810))
    assert (result.cause, result.count, result.windows) == (rec.CAUSE_INVALID_WINDOW, 1000, 5)


def test_trace_invalid_window_detail():
    # no filtered count yet: count 0, the invalid window counted
    count, _ = trace_windows([(trace.OSC, 1000), (trace.OSC, None)])
    result = trace.run_trace(count, 4, (990, 1010), (790, 810), (3, 70, 9))
    assert (result.record_status(), result.cause, result.count, result.windows) == (
        rec.STATUS_FAIL, rec.CAUSE_INVALID_WINDOW, 0, 2)
    assert result.detail() == rec.pack_osc_detail(3, 70, 9, 0, 2)

    # the last filtered count of the PLL, not the later raw windows
    windows = [(trace.OSC, 1000)] * 5 + [(trace.PLL, c) for c in (800, 802, 801, 790, None)]
    count, _ = trace_windows(windows)
    result = trace.run_trace(count, 5, (990, 1010), (780, 810))
    assert (result.cause, result.count, result.windows) == (rec.CAUSE_INVALID_WINDOW, 801, 10)


def test_trace_lock_loss():
    # between or in the PLL windows: fail with lock loss, the window taken is not counted
    count, queue = trace_windows([(trace.OSC, 1000), (trace.OSC, 1004), (trace.OSC, 998), (trace.PLL, trace.LOCK_LOSS)])
    result = trace.run_trace(count, 3, (990, 1010), (790, 810), (1, 2, 3))
    assert (result.record_status(), result.cause, result.count, result.windows) == (
        rec.STATUS_FAIL, rec.CAUSE_LOCK_LOSS, 1000, 3)
    assert result.record(4, online=1) == rec.ResultRecord(
        4, rec.KIND_TRACE, 0, rec.STATUS_FAIL, 1, rec.CAUSE_LOCK_LOSS, 1, rec.pack_osc_detail(1, 2, 3, 1000, 3))
    assert not queue

    windows = [(trace.OSC, 1000)] * 5 + [(trace.PLL, c) for c in (800, 806, 803, 799, trace.LOCK_LOSS)]
    count, _ = trace_windows(windows)
    result = trace.run_trace(count, 5, (990, 1010), (790, 810))
    assert (result.status(), result.cause, result.count, result.windows) == (rec.DONE_FAIL, rec.CAUSE_LOCK_LOSS, 803, 9)


def test_trace_lock_timeout():
    count, _ = trace_windows([(trace.OSC, c) for c in (1000, 1007, 1003, 1001)] + [(trace.PLL, trace.LOCK_TIMEOUT)])
    result = trace.run_trace(count, 4, (990, 1010), (790, 810), (1, 2, 3))
    assert (result.status(), result.record_status(), result.cause, result.count, result.windows) == (
        rec.DONE_SKIPPED, rec.STATUS_SKIPPED, rec.CAUSE_LOCK_TIMEOUT, 1003, 4)

    # only before the first PLL window, and never for the oscillator
    count, _ = trace_windows([(trace.OSC, 1000)] * 3 + [(trace.PLL, 800), (trace.PLL, trace.LOCK_TIMEOUT)])
    with pytest.raises(ValueError):
        trace.run_trace(count, 3, (990, 1010), (790, 810))
    count, _ = trace_windows([(trace.OSC, trace.LOCK_LOSS)])
    with pytest.raises(ValueError):
        trace.run_trace(count, 3, (990, 1010), (790, 810))


def test_trim_outputs_after_a_run():
    fuse = (5, 70, 9)
    trimmed = (17, 60, 8)
    passed = trim.TrimResult(True, rec.CAUSE_NONE, *trimmed, 1000, 30)
    failed = trim.TrimResult(False, rec.CAUSE_TOLERANCE, *trimmed, 1100, 30)
    assert trim.outputs_after(rec.KIND_TRIM, fuse, fuse, passed) == trimmed
    assert trim.outputs_after(rec.KIND_TRIM, trimmed, fuse, failed) == fuse
    assert trim.outputs_after(rec.KIND_TRIM, trimmed, fuse, None) == fuse
    # a trace, whatever its end, leaves them
    assert trim.outputs_after(rec.KIND_TRACE, trimmed, fuse) == trimmed
    assert trim.outputs_after(rec.KIND_TRACE, fuse, fuse) == fuse


def test_clock_frequency_model():
    assert trim.osc_mhz(16, trim.FINE_START, 8) == trim.OSC_BASE_MHZ
    assert trim.window_count(400.0, 256) == 1024
    assert trim.count_of_period(trim.period_ps(400.0), 256) == 1024
    assert trim.reciprocal_for(1024) == round(4096 / (1024 * trim.FINE_STEP))
