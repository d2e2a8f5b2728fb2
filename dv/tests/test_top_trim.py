import concurrent.futures
import json
import multiprocessing
from pathlib import Path

import pytest

import runner
import top_trim
from env import builds
from model import records as rec
from model import trace

HERE = Path(__file__).resolve().parent
MODULE = HERE / "top_trim.py"
RUNS = 40
SHARES = 2
SHORT_RUNS = 4
SHORT_SHARE = 2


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


@pytest.mark.parametrize("case", list(top_trim.TRACE_CASES))
def test_top_trace(case):
    builds.run_case(MODULE, f"trace_outliers_and_limits/case={case}", seed=8)


def run_share(first, count, folder):
    """One share of the trim runs in a simulator process of its own."""
    import sys

    sys.path.insert(0, str(HERE))
    parameters, _ = builds.BUILDS["default"]
    simulator = runner.build(parameters=parameters, name="top/default")
    results = folder / f"runs_{first}.json"
    env = {"TRIM_RESULTS": str(results), "TRIM_RUNS": str(count), "TRIM_FIRST_RUN": str(first)}
    try:
        simulator.test(
            test_module=["top_trim"],
            hdl_toplevel=runner.TOP,
            testcase="trim_target_runs",
            seed=9 + first,
            extra_env=env,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{9 + first}"],
            test_dir=simulator.build_dir / f"top_trim_{first}",
        )
    except SystemExit as error:
        return f"runs {first} to {first + count - 1}: simulation failed ({error})"
    return None


@pytest.mark.slow
def test_top_trim_figure(tmp_path):
    # two simulator processes, because one top-level process takes too long for 40 trims
    shares = [(first, RUNS // SHARES) for first in range(0, RUNS, RUNS // SHARES)]
    context = multiprocessing.get_context("fork")
    with concurrent.futures.ProcessPoolExecutor(SHARES, mp_context=context) as pool:
        failures = list(pool.map(run_share, *zip(*shares), [tmp_path] * SHARES))
    good = 0
    runs = 0
    for first, _ in shares:
        results = tmp_path / f"runs_{first}.json"
        assert results.exists(), f"runs from {first}: no results written"
        share = json.loads(results.read_text())
        print("\n".join(share["lines"]))
        good += share["good"]
        runs += share["runs"]
    print(f"{good} of {runs} trims within +-0.5% of target in at most 32 windows")
    assert runs == RUNS
    assert good >= 0.95 * RUNS, f"{good} of {RUNS} trims within +-0.5% in at most 32 windows"
    assert not any(failures), "; ".join(failure for failure in failures if failure)


@pytest.mark.parametrize("first", range(0, SHORT_RUNS, SHORT_SHARE))
def test_top_trim_short(tmp_path, first):
    # four runs in make test, two to an item, and the 40-run figure in make test-slow
    failure = run_share(first, SHORT_SHARE, tmp_path)
    results = tmp_path / f"runs_{first}.json"
    assert results.exists(), "no results written"
    share = json.loads(results.read_text())
    print("\n".join(share["lines"]))
    assert share["runs"] == SHORT_SHARE
    assert share["good"] >= 0.95 * SHORT_SHARE, f"{share['good']} of {SHORT_SHARE} trims within +-0.5% in at most 32 windows"
    assert failure is None, failure
