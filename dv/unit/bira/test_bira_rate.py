from pathlib import Path

from runner import run

SOURCES = [
    "rtl/common/common.f",
    "rtl/march/march.f",
    "rtl/bira/bira.f",
    "dv/unit/march/mbst_march_tb.sv",
]


def test_bira_rate():
    run(Path(__file__).with_name("tb_bira_rate.py"), toplevel="mbst_march_tb", sources=SOURCES)
