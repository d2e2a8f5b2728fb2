from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_dump_faults.py"


@pytest.mark.parametrize("tests", builds.items(MODULE))
def test_top_dump_faults(tests):
    builds.run(MODULE, seed=21, tests=tests)
