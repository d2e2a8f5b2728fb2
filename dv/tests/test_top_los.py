from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_los.py"


@pytest.mark.parametrize("tests", builds.items(MODULE))
def test_top_los(tests):
    builds.run(MODULE, seed=12, tests=tests)
