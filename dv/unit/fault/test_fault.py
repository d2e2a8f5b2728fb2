from pathlib import Path

from runner import run

HERE = Path(__file__).parent
BOOT_WATCHDOG_CYCLES = 3000


def test_fault():
    run(
        HERE / "tb_fault.py",
        toplevel="mbst_fault",
        sources=["rtl/common/common.f", "rtl/fault/fault.f"],
        parameters={"BOOT_WATCHDOG_CYCLES": BOOT_WATCHDOG_CYCLES},
        env={"BOOT_WATCHDOG_CYCLES": str(BOOT_WATCHDOG_CYCLES)},
    )
