from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_lock_verdict.py"
SEED = 13


@pytest.mark.parametrize("case", builds.variant_items(MODULE))
def test_top_lock_verdict(case):
    builds.run_variant(MODULE, case, SEED)
