from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_fallback.py"
SLOW = ("fallback_fails_faulty_group",)


@pytest.mark.parametrize("tests", builds.items(MODULE, slow=SLOW))
def test_top_fallback(tests):
    builds.run(MODULE, seed=6, tests=tests)
