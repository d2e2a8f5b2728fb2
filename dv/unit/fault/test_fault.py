import os
from pathlib import Path

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[3]
BUILD = ROOT / "build" / "regs_fault" / "fault"
BOOT_WATCHDOG_CYCLES = 3000


def sources():
    files = [ROOT / "rtl/common/mbst_pkg.sv"]
    for line in (ROOT / "rtl/fault/fault.f").read_text().split():
        files.append(ROOT / line)
    return files


def test_fault():
    runner = get_runner("verilator")
    runner.build(
        sources=sources(),
        hdl_toplevel="mbst_fault",
        parameters={"BOOT_WATCHDOG_CYCLES": BOOT_WATCHDOG_CYCLES},
        build_dir=BUILD,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        timescale=("1ps", "1ps"),
        always=True,
    )
    runner.test(
        hdl_toplevel="mbst_fault",
        test_module="tb_fault",
        test_dir=Path(__file__).parent,
        build_dir=BUILD,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{os.environ.get('VERILATOR_SEED', '1')}"],
        extra_env={"BOOT_WATCHDOG_CYCLES": str(BOOT_WATCHDOG_CYCLES)},
        results_xml=str(BUILD / "results.xml"),
    )
