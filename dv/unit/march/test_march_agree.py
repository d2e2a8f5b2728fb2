from pathlib import Path

from runner import run

SOURCES = [
    "rtl/common/common.f",
    "rtl/march/march.f",
    "rtl/bira/bira.f",
    "dv/unit/march/mbst_march_tb.sv",
]


def test_march_agree():
    run(Path(__file__).with_name("tb_march_agree.py"), toplevel="mbst_march_tb", sources=SOURCES)
