from pathlib import Path

from runner import run

SOURCES = ["rtl/common/common.f", "rtl/bira/bira.f"]
FOLDER = Path(__file__).parent


def test_bira_alloc():
    run(FOLDER / "tb_bira_alloc.py", toplevel="mbst_bira_alloc", sources=SOURCES)


def test_bira_crc():
    run(FOLDER / "tb_bira_crc.py", toplevel="mbst_bira_crc", sources=SOURCES)
