from pathlib import Path

import runner

SOURCES = ["rtl/common/mbst_pkg.sv", "rtl/common/mbst_sync.sv", "rtl/part/part.f"]
TESTBENCH = Path(__file__).with_name("tb_part.py")

OFFLINE_TESTS = [
    "offline_session_with_global_reset",
    "offline_session_without_global_reset",
    "offline_close_waits_for_busy_and_stuck",
    "bypass_releases_at_once",
]
ONLINE_TESTS = [
    "online_window",
    "online_debounce_chatter",
    "online_debounce_limit",
    "online_debounce_short",
    "online_debounce_zero",
    "quiesce_timeout",
    "quiesce_timeout_boundary",
    "quiesce_loss",
    "quiesce_loss_with_stuck_capture",
    "reset_in_mid_online_window",
]


def test_part():
    runner.run(TESTBENCH, toplevel="mbst_part", sources=SOURCES, testcase=OFFLINE_TESTS + ONLINE_TESTS,
               name="clkpart/part")


def test_part_without_online():
    runner.run(TESTBENCH, toplevel="mbst_part", sources=SOURCES, parameters={"ONLINE_EN": 0},
               testcase=OFFLINE_TESTS + ["online_disabled"], name="clkpart/part_no_online")
