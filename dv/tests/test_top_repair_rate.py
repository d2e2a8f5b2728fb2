from pathlib import Path

from env import builds

HERE = Path(__file__).resolve().parent


def test_top_repair_rate():
    builds.run(HERE / "top_repair_rate.py", seed=7)
