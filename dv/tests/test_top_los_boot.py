from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_los_boot.py"


@pytest.mark.parametrize("tests", builds.items(MODULE))
def test_top_los_boot(tests):
    builds.run(MODULE, seed=13, tests=tests)
