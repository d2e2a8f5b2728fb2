import os
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[3]
BUILD = ROOT / "build" / "regs_fault"

BUILDS = {
    "default": {"ONLINE_EN": 1, "REPAIR_EN": 1, "OSC_EN": 1},
    "reduced": {"ONLINE_EN": 0, "REPAIR_EN": 0, "OSC_EN": 0},
}


def sources():
    files = [ROOT / "rtl/common/mbst_pkg.sv", ROOT / "rtl/common/mbst_ram_1r1w.sv"]
    for line in (ROOT / "rtl/regs/regs.f").read_text().split():
        files.append(ROOT / line)
    return files


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_regs(build):
    parameters = BUILDS[build]
    build_dir = BUILD / f"regs_{build}"
    runner = get_runner("verilator")
    runner.build(
        sources=sources(),
        hdl_toplevel="mbst_regs",
        parameters=parameters,
        build_dir=build_dir,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        timescale=("1ps", "1ps"),
        always=True,
    )
    runner.test(
        hdl_toplevel="mbst_regs",
        test_module="tb_regs",
        test_dir=Path(__file__).parent,
        build_dir=build_dir,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{os.environ.get('VERILATOR_SEED', '1')}"],
        extra_env={name: str(value) for name, value in parameters.items()},
        results_xml=str(build_dir / "results.xml"),
    )
