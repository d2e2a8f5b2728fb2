from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_review.py"
# the summary reads the results of every offset
TOGETHER = [("completions_meet_watchdog", "completions_meet_watchdog_summary")]
SLOW = ("fallback_trace_requests_pll",)


@pytest.mark.parametrize("tests", builds.items(MODULE, together=TOGETHER, slow=SLOW))
def test_top_review(tests):
    builds.run(MODULE, seed=9, tests=tests)
