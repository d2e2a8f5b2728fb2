from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_reseed_boot.py"

KNOWN = {
    "unused_seed_fields": "the boot accepts a patterns-per-seed field above 8 with S = 0, and a PRPG channel "
                          "assertion then stops the simulation at the start of the run",
}


def items():
    params = []
    for param in builds.items(MODULE):
        reason = KNOWN.get(param.id)
        marks = list(param.marks) + ([pytest.mark.xfail(strict=True, reason=reason)] if reason else [])
        params.append(pytest.param(*param.values, id=param.id, marks=marks))
    return params


@pytest.mark.parametrize("tests", items())
def test_top_reseed_boot(tests):
    builds.run(MODULE, seed=14, tests=tests)
