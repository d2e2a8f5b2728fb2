from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_class_cover.py"


@pytest.mark.parametrize("tests", builds.items(MODULE))
def test_top_class_cover(tests):
    builds.run(MODULE, seed=33, tests=tests)
