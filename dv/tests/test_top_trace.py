from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_trace.py"


@pytest.mark.parametrize("tests", builds.items(MODULE))
def test_top_trace(tests):
    builds.run(MODULE, seed=12, tests=tests)
