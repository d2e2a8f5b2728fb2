import shutil
from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_jtag_openocd.py"


@pytest.mark.parametrize("tests", builds.items(MODULE))
def test_top_jtag_openocd(tests):
    assert shutil.which("openocd"), "openocd is not installed, so the JTAG debug test cannot run"
    builds.run(MODULE, seed=6, tests=tests)
