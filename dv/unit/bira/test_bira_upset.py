from pathlib import Path

from runner import run

# the sources of test_bira, so that both share one build
SOURCES = [
    "rtl/common/common.f",
    "rtl/bira/bira.f",
    "dv/cover/mbst_bira_fuse_cover.sv",
    "dv/cover/mbst_bira_engine_cover.sv",
    "dv/cover/mbst_bira_fuse_bind.sv",
    "dv/cover/mbst_bira_engine_bind.sv",
]


def test_bira_upset():
    run(Path(__file__).with_name("tb_bira_upset.py"), toplevel="mbst_bira", sources=SOURCES)
