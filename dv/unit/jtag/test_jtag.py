import zlib
from pathlib import Path

import pytest

import runner

HERE = Path(__file__).resolve().parent
SOURCES = ("rtl/common/common.f", "rtl/jtag/jtag.f", "dv/cover/mbst_jtag_cover.sv", "dv/cover/mbst_jtag_bind.sv")
OTHER_IDCODE = 0x3C5A9E17

TESTS = [
    "tap_transitions",
    "tap_registers",
    "idle_counts",
    "sticky_busy",
    "reset_trst",
    "reset_tms",
    "reset_core",
    "sticky_tms_recovery",
    "trst_first_edge",
    "debug_enable",
    "pins_with_tck_stopped",
    "slow_tck",
]


def seed(testcase):
    return zlib.crc32(f"jtag:{testcase}".encode()) & 0x7FFFFFFF


@pytest.mark.parametrize("testcase", TESTS)
def test_jtag(testcase):
    runner.run(HERE / "tb_jtag.py", toplevel="mbst_jtag", sources=SOURCES, testcase=testcase, seed=seed(testcase),
               name="jtag/jtag")


def test_jtag_idcode_parameter():
    runner.run(
        HERE / "tb_jtag.py",
        toplevel="mbst_jtag",
        sources=SOURCES,
        parameters={"JTAG_IDCODE": OTHER_IDCODE},
        testcase="tap_registers",
        seed=seed("idcode_parameter"),
        env={"JTAG_IDCODE": hex(OTHER_IDCODE)},
        name="jtag/jtag_idcode",
    )
