from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_dump_content.py"


@pytest.mark.parametrize("tests", builds.items(MODULE))
def test_top_dump_content(tests):
    builds.run(MODULE, seed=29, tests=tests)
