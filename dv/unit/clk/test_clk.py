from pathlib import Path

import runner

SOURCES = ["rtl/common/mbst_pkg.sv", "rtl/common/mbst_sync.sv", "rtl/clk/clk.f"]


def test_clk():
    runner.run(Path(__file__).with_name("tb_clk.py"), toplevel="mbst_clk", sources=SOURCES,
               name="clkpart/clk")
