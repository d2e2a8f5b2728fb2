from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_first_signature.py"


@pytest.mark.parametrize("tests", builds.items(MODULE))
def test_top_first_signature(tests):
    builds.run(MODULE, seed=17, tests=tests)
