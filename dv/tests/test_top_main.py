from pathlib import Path

from env import builds

HERE = Path(__file__).resolve().parent


def test_top_main():
    builds.run(HERE / "top_main.py")
