from pathlib import Path

from env import builds

HERE = Path(__file__).resolve().parent


def test_top_bad_input():
    builds.run(HERE / "top_bad_input.py", seed=10)
