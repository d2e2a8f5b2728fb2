from pathlib import Path

from env import builds

HERE = Path(__file__).resolve().parent


def test_top_corner():
    builds.run(HERE / "top_corner.py", seed=10)
