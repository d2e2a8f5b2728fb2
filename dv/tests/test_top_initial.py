from pathlib import Path

import pytest

from env import builds

HERE = Path(__file__).resolve().parent


@pytest.mark.parametrize("seed", [1, 8, 12, 15, 20])
def test_top_initial(seed):
    builds.run(HERE / "top_initial.py", seed=seed)
