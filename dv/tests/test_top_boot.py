from pathlib import Path

from env import builds

HERE = Path(__file__).resolve().parent


def test_top_boot():
    builds.run(HERE / "top_boot.py", seed=2)
