import pytest
from pathlib import Path

from env import builds

HERE = Path(__file__).resolve().parent


@pytest.mark.slow
def test_top_review():
    builds.run(HERE / "top_review.py", seed=9)
