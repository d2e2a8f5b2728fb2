from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_short_reset.py"
ITEMS = builds.items(MODULE)
# cases of units that the reduced build leaves out
DEFAULT_ONLY = (
    "one_cycle_reset_after_fuse_word",
    "one_cycle_reset_in_chain_load",
    "one_cycle_reset_in_repair_shift",
    "one_cycle_reset_with_program_request",
    "one_cycle_reset_in_trim",
    "one_cycle_ref_reset_in_window",
    "one_cycle_osc_reset_in_window",
    "one_cycle_pll_reset_in_window",
    "one_cycle_domain_resets_at_window_start",
    "one_cycle_reset_in_online_window",
    "one_cycle_reset_after_trim",
    "one_cycle_reset_after_corrupt_fuses",
    "one_cycle_reset_after_quiesce_timeout",
    "one_cycle_reset_in_online_closing",
    "one_cycle_reset_in_trace",
    "one_cycle_reset_in_cam_write",
)


@pytest.mark.parametrize("tests", ITEMS)
def test_top_short_reset(tests):
    builds.run(MODULE, seed=23, tests=tests)


@pytest.mark.parametrize("tests", [item for item in ITEMS if item.values[0][0] not in DEFAULT_ONLY])
def test_top_short_reset_reduced(tests):
    builds.run(MODULE, build="reduced", seed=23, tests=tests)
