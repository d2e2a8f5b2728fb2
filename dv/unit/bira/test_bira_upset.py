from pathlib import Path

from runner import run
from test_bira import SOURCES


def test_bira_upset():
    run(Path(__file__).with_name("tb_bira_upset.py"), toplevel="mbst_bira", sources=SOURCES)
