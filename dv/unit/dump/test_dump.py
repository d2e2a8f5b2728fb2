from pathlib import Path

import runner

SOURCES = ["rtl/common/mbst_pkg.sv", "rtl/common/mbst_ram_1r1w.sv", "rtl/dump/dump.f"]


def test_dump():
    runner.run(Path(__file__).with_name("tb_dump.py"), toplevel="mbst_dump", sources=SOURCES, name="dump")
