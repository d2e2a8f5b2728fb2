from pathlib import Path

from model import records as rec
from runner import run

SOURCES = [
    "rtl/common/common.f",
    "rtl/bira/bira.f",
    "dv/cover/mbst_bira_fuse_cover.sv",
    "dv/cover/mbst_bira_engine_cover.sv",
    "dv/cover/mbst_bira_fuse_bind.sv",
    "dv/cover/mbst_bira_engine_bind.sv",
]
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


# group 0 starts with a TCAM and a register file and has SRAMs at 12 to 15, group 1 a TCAM at
# position 15 only, group 2 a register file at position 0 only
OTHER_CLASSES = rec.pack_macro_classes(
    [
        [rec.MACRO_TCAM, rec.MACRO_REGFILE] + [rec.MACRO_SRAM] * 14,
        [rec.MACRO_SRAM] * 15 + [rec.MACRO_TCAM],
        [rec.MACRO_REGFILE] + [rec.MACRO_SRAM] * 15,
    ]
    + [rec.DEFAULT_GROUP_CLASSES] * (rec.NUM_GROUPS - 3)
)


def test_bira_classes():
    run(
        TESTBENCH.with_name("tb_bira_classes.py"),
        toplevel="mbst_bira",
        sources=SOURCES,
        parameters={"MACRO_CLASS": f"{rec.MACRO_CLASS_W}'h{OTHER_CLASSES:x}"},
        env={"BIRA_MACRO_CLASS": f"{OTHER_CLASSES:x}"},
        name="mbst_bira-classes",
    )
