import pytest
from pathlib import Path

from env import builds

HERE = Path(__file__).resolve().parent


@pytest.mark.slow
def test_top_fallback():
    builds.run(HERE / "top_fallback.py", seed=6)
