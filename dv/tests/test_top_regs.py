from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_regs.py"


@pytest.mark.parametrize("tests", builds.items(MODULE))
def test_top_regs(tests):
    builds.run(MODULE, seed=4, tests=tests)
