from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_corner.py"


@pytest.mark.parametrize("tests", builds.items(MODULE))
def test_top_corner(tests):
    builds.run(MODULE, seed=10, tests=tests)
