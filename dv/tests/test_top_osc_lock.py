from pathlib import Path

from env import builds

HERE = Path(__file__).resolve().parent


def test_top_osc_lock():
    builds.run(HERE / "top_osc_lock.py", seed=7)
