from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_figures.py"


@pytest.mark.parametrize("tests", builds.items(MODULE))
def test_top_figures(tests):
    builds.run(MODULE, seed=5, tests=tests)
