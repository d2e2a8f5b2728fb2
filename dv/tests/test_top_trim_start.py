from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_trim_start.py"
SEED = 17


@pytest.mark.parametrize("case", builds.variant_items(MODULE))
def test_top_trim_start(case):
    builds.run_variant(MODULE, case, SEED)
