from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_debug_mix.py"


@pytest.mark.parametrize("tests", builds.items(MODULE))
def test_top_debug_mix(tests):
    builds.run(MODULE, seed=7, tests=tests)
