from pathlib import Path

import pytest

import runner

HERE = Path(__file__).resolve().parent
SOURCES = ("rtl/common/mbst_pkg.sv", "rtl/common/mbst_sync.sv", "rtl/osc/osc.f")
RESULTS = runner.BUILD_ROOT / "osc" / "trim_target_run.txt"

TESTS = [
    "trim_matches_model",
    "trim_target_run",
    "temperature_code",
    "osc_reset",
    "ref_reset",
    "pll_reset",
    "core_reset",
    "abort_mid_trim",
    "trace_runs",
    "trace_lock_timeout",
    "trace_lock_loss_in_window",
    "trace_lock_loss_between_windows",
    "trace_invalid_window_detail",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_osc(testcase):
    runner.run(
        HERE / "tb_osc.py",
        toplevel="mbst_osc",
        sources=SOURCES,
        parameters={"OSC_EN": 1},
        testcase=testcase,
        env={"OSC_RESULTS": str(RESULTS)},
        name="osc/osc_en1",
    )


def test_osc_disabled():
    runner.run(
        HERE / "tb_osc.py",
        toplevel="mbst_osc",
        sources=SOURCES,
        parameters={"OSC_EN": 0},
        testcase="osc_disabled",
        name="osc/osc_en0",
    )
