from pathlib import Path

import pytest

import runner

SOURCES = ("rtl/common/mbst_pkg.sv", "rtl/common/mbst_ram_1r1w.sv", "rtl/boot/boot.f", "dv/cover/mbst_boot_cover.sv",
           "dv/cover/mbst_boot_bind.sv")

# the full build reads its image from just below a 4 KB boundary
BUILDS = {
    "default": {"ONLINE_EN": 1, "REPAIR_EN": 1, "OSC_EN": 1, "FLASH_BASE": 0x10FA0},
    "reduced": {"ONLINE_EN": 0, "REPAIR_EN": 0, "OSC_EN": 0, "FLASH_BASE": 0},
}


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_boot(build):
    parameters = BUILDS[build]
    runner.run(
        Path(__file__).parent / "tb_boot.py",
        toplevel="mbst_boot",
        sources=SOURCES,
        parameters=parameters,
        env={name: str(value) for name, value in parameters.items()},
        name=f"boot/{build}",
    )
