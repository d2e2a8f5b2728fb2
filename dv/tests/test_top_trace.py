from pathlib import Path

import pytest

import top_trace
from env import builds

MODULE = Path(__file__).resolve().parent / "top_trace.py"
SEED = 12
# the cases of these tests run as items of their own
SPLIT = {
    "trace_lock_loss": [f"trace_lock_loss/part={part}" for part in top_trace.LOSS_PARTS],
    "trace_invalid_window": [f"trace_invalid_window/case={case}" for case in top_trace.INVALID_CASES],
}


def items():
    params = []
    for item in builds.items(MODULE):
        tests = item.values[0]
        if tests[0] in SPLIT:
            params += [pytest.param([variant], id=variant.replace("/", "-")) for variant in SPLIT[tests[0]]]
        else:
            params.append(item)
    return params


@pytest.mark.parametrize("tests", items())
def test_top_trace(tests):
    if "/" in tests[0]:
        builds.run_case(MODULE, tests[0], seed=SEED)
    else:
        builds.run(MODULE, seed=SEED, tests=tests)
