from pathlib import Path

from env import builds

HERE = Path(__file__).resolve().parent


def test_top_fallback():
    builds.run(HERE / "top_fallback.py", seed=6)
