from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_reseed.py"


@pytest.mark.parametrize("tests", builds.items(MODULE))
def test_top_reseed(tests):
    builds.run(MODULE, seed=23, tests=tests)
