from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_clksel.py"


@pytest.mark.parametrize("tests", builds.items(MODULE))
def test_top_clksel(tests):
    builds.run(MODULE, tests=tests)
