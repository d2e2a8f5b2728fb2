from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_reseed.py"
KNOWN_FAILURES = {
    "ignored_seed_fields": "an LBIST sequencer assertion fires on a patterns-per-seed field above 8 in a test with "
                           "S = 0, which the interface specification (Test descriptor) leaves unused and unchecked",
}


def items():
    params = []
    for param in builds.items(MODULE):
        reason = KNOWN_FAILURES.get(param.id)
        if reason:
            param = pytest.param(*param.values, id=param.id,
                                 marks=[*param.marks, pytest.mark.xfail(strict=True, reason=reason)])
        params.append(param)
    return params


@pytest.mark.parametrize("tests", items())
def test_top_reseed(tests):
    builds.run(MODULE, seed=23, tests=tests)
