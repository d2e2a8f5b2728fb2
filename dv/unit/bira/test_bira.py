from pathlib import Path

from runner import run

SOURCES = ["rtl/common/common.f", "rtl/bira/bira.f"]
TESTBENCH = Path(__file__).with_name("tb_bira.py")


def test_bira():
    run(TESTBENCH, toplevel="mbst_bira", sources=SOURCES)


def test_bira_not_built():
    run(
        TESTBENCH,
        toplevel="mbst_bira",
        sources=SOURCES,
        parameters={"REPAIR_EN": 0},
        env={"BIRA_REPAIR_EN": "0"},
    )


def test_bira_narrow():
    run(
        TESTBENCH.with_name("tb_bira_narrow.py"),
        toplevel="mbst_bira",
        sources=SOURCES,
        parameters={"MEM_ADDR_WIDTH": 10, "MEM_DATA_WIDTH": 72},
    )
