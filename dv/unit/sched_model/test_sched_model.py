from pathlib import Path

import pytest

import runner

SOURCES = ("rtl/common/common.f", "rtl/sched/sched.f")
TESTBENCH = Path(__file__).with_name("tb_sched_model.py")
TESTS = [
    "random_offline_sessions",
    "completions_meeting",
    "dr2_expiry_behind_completions",
    "dr7_queue_not_drained",
    "clock_aborts",
    "online_quiesce",
    "quiesce_loss_before_retry",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_sched_model(testcase):
    runner.run(TESTBENCH, toplevel="mbst_sched", sources=SOURCES, testcase=testcase, name="model/sched")
