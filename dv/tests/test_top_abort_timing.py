import sys
from pathlib import Path

import pytest

from env import builds

MODULE = Path(__file__).resolve().parent / "top_abort_timing.py"
SEED = 29


def variants(name):
    """Names that cocotb gives the variants of a parametrized test."""
    sys.path.insert(0, str(MODULE.parent))
    try:
        module = __import__(MODULE.stem)
    finally:
        sys.path.remove(str(MODULE.parent))
    test = getattr(module, name)
    if hasattr(test, "generate_tests"):
        return [variant.name for variant in test.generate_tests()]
    return [name]


def items():
    """One item for each variant, so that the workers share them."""
    return [pytest.param(name, id=name.replace("/", "-"))
            for item in builds.items(MODULE) for name in variants(item.values[0][0])]


@pytest.mark.parametrize("case", items())
def test_top_abort_timing(case):
    if "/" in case:
        builds.run_case(MODULE, case, seed=SEED)
    else:
        builds.run(MODULE, seed=SEED, tests=[case])
