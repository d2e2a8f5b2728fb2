from pathlib import Path

from env import builds

HERE = Path(__file__).resolve().parent


def test_top_regs():
    builds.run(HERE / "top_regs.py", seed=4)
