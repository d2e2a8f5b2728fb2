from pathlib import Path

from env import builds

HERE = Path(__file__).resolve().parent


def test_top_figures():
    builds.run(HERE / "top_figures.py", seed=5)
