from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_abort_timing.py"
SEED = 29


@pytest.mark.parametrize("case", builds.variant_items(MODULE))
def test_top_abort_timing(case):
    builds.run_variant(MODULE, case, SEED)
