from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_dump.py"
ITEMS = builds.items(MODULE)


@pytest.mark.parametrize("tests", ITEMS)
def test_top_dump(tests):
    builds.run(MODULE, seed=17, tests=tests)


@pytest.mark.parametrize("tests", ITEMS)
def test_top_dump_reduced(tests):
    builds.run(MODULE, build="reduced", seed=17, tests=tests)
