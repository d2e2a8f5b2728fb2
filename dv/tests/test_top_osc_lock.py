from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_osc_lock.py"


@pytest.mark.parametrize("tests", builds.items(MODULE))
def test_top_osc_lock(tests):
    builds.run(MODULE, seed=7, tests=tests)
