from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_review.py"
SEED = 9
# the summary reads the results of every offset
TOGETHER = [("completions_meet_watchdog", "completions_meet_watchdog_summary")]
SLOW = ("fallback_trace_requests_pll",)


def items():
    """The items of builds.items, with the variants of a parametrized test outside the groups
    split into items of their own, so that the workers share them."""
    result = []
    for item in builds.items(MODULE, together=TOGETHER, slow=SLOW):
        group = item.values[0]
        names = builds.variants(MODULE, group[0]) if len(group) == 1 else []
        if len(names) < 2:
            result.append(item)
            continue
        for name in names:
            result.append(pytest.param([name], id=name.replace("/", "-"), marks=item.marks))
    return result


@pytest.mark.parametrize("tests", items())
def test_top_review(tests):
    if "/" in tests[0]:
        builds.run_case(MODULE, tests[0], seed=SEED)
    else:
        builds.run(MODULE, seed=SEED, tests=tests)
