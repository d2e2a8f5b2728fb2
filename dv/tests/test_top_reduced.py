from pathlib import Path

from env import builds

HERE = Path(__file__).resolve().parent


def test_top_reduced():
    builds.run(HERE / "top_reduced.py", build="reduced", seed=7)
