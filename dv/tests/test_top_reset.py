from pathlib import Path

from env import builds

HERE = Path(__file__).resolve().parent


def test_top_reset():
    builds.run(HERE / "top_reset.py", seed=3)
