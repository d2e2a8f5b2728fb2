from pathlib import Path

import pytest
from runner import BUILDS, run

HERE = Path(__file__).parent


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_regs(build):
    parameters = {"ONLINE_EN": 1, "REPAIR_EN": 1, "OSC_EN": 1}
    parameters.update(BUILDS[build])
    run(
        HERE / "tb_regs.py",
        toplevel="mbst_regs",
        sources=["rtl/common/common.f", "rtl/regs/regs.f", "dv/cover/mbst_regs_cover.sv", "dv/cover/mbst_regs_bind.sv"],
        parameters=parameters,
        env={name: str(value) for name, value in parameters.items()},
    )
