from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_bad_input.py"


@pytest.mark.parametrize("tests", builds.items(MODULE))
def test_top_bad_input(tests):
    builds.run(MODULE, seed=10, tests=tests)
