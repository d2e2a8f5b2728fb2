from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_hang.py"
# cases of the build without ONLINE_EN, REPAIR_EN and OSC_EN
REDUCED = ("aborted_march_without_repair_reduced",)
ITEMS = builds.items(MODULE)


@pytest.mark.parametrize("tests", [item for item in ITEMS if item.values[0][0] not in REDUCED])
def test_top_hang(tests):
    builds.run(MODULE, seed=13, tests=tests)


@pytest.mark.parametrize("tests", [item for item in ITEMS if item.values[0][0] in REDUCED])
def test_top_hang_reduced(tests):
    builds.run(MODULE, build="reduced", seed=13, tests=tests)
