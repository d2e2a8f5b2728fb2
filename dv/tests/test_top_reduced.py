from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_reduced.py"


@pytest.mark.parametrize("tests", builds.items(MODULE))
def test_top_reduced(tests):
    builds.run(MODULE, build="reduced", seed=7, tests=tests)
