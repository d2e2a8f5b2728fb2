from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_reset.py"


@pytest.mark.parametrize("tests", builds.items(MODULE))
def test_top_reset(tests):
    builds.run(MODULE, seed=3, tests=tests)
