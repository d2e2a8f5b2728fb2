import json
import os
from pathlib import Path

import pytest

from env import builds
from model import records as rec
from model import trace

HERE = Path(__file__).resolve().parent
RUNS = 40


def test_trace_model_filters_one_outlier():
    counts = {trace.OSC: [1000, 1300, 1001, 999, 1002], trace.PLL: [640, 641, 100, 639, 640]}
    result = trace.run_trace(lambda source, index: counts[source][index], 5, (990, 1010), (630, 650), (1, 2, 3))
    assert result.passed and result.cause == rec.CAUSE_NONE
    assert (result.count, result.windows) == (639, 10)
    assert [value for _, _, value in result.filtered] == [1001, 1001, 1001, 640, 639, 639]


def test_trace_model_two_outliers_fail_the_limit():
    counts = {trace.OSC: [1000, 1300, 1290, 1000, 1000], trace.PLL: [640] * 5}
    result = trace.run_trace(lambda source, index: counts[source][index], 5, (990, 1010), (630, 650), (1, 2, 3))
    assert (result.passed, result.cause, result.count, result.windows) == (False, rec.CAUSE_LIMIT, 1290, 3)


def test_trace_model_pll_limit_and_invalid_window():
    counts = {trace.OSC: [1000] * 3, trace.PLL: [640, 600, 600]}
    result = trace.run_trace(lambda source, index: counts[source][index], 3, (990, 1010), (630, 650), (0, 64, 8))
    assert (result.passed, result.cause, result.count, result.windows) == (False, rec.CAUSE_LIMIT, 600, 6)
    assert result.detail() == rec.pack_osc_detail(0, 64, 8, 600, 6)

    counts = {trace.OSC: [1000, 1000, 1000, None], trace.PLL: [640] * 4}
    result = trace.run_trace(lambda source, index: counts[source][index], 4, (990, 1010), (630, 650), (0, 64, 8))
    assert (result.passed, result.cause, result.windows) == (False, rec.CAUSE_INVALID_WINDOW, 4)


def test_top_trace():
    builds.run(HERE / "top_trim.py", seed=8, testcase="trace_outliers_and_limits")


@pytest.mark.slow
def test_top_trim_figure(tmp_path):
    results = tmp_path / "trim_figure.json"
    os.environ["TRIM_RESULTS"] = str(results)
    os.environ["TRIM_RUNS"] = str(RUNS)
    try:
        builds.run(HERE / "top_trim.py", seed=9, testcase="trim_target_runs")
    finally:
        del os.environ["TRIM_RESULTS"], os.environ["TRIM_RUNS"]
    figure = json.loads(results.read_text())
    print("\n".join(figure["lines"]))
    print(f"{figure['good']} of {figure['runs']} trims within +-0.5% of target in at most 32 windows")
    assert figure["runs"] == RUNS
    assert figure["good"] >= 0.95 * RUNS, f"{figure['good']} of {RUNS} trims within +-0.5% in at most 32 windows"
