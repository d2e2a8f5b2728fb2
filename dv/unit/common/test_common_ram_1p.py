import os
import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from runner import MACRO_MODELS, run

MACROS = {"MBST_ASAP7_MACROS": 1}

# parameters, defines, and the macro and tiling that the mapping must pick
CONFIGS = {
    "array": ({"WIDTH": 24, "DEPTH": 40}, {}, None),
    "macro_single": ({"WIDTH": 128, "DEPTH": 64}, MACROS, ("g_64x256", 1, 1)),
    "macro_tiled": ({"WIDTH": 72, "DEPTH": 300}, MACROS, ("g_128x64", 3, 2)),
}


def check_mapping(dut, mapping):
    if mapping is None:
        assert hasattr(dut, "g_array"), "behavioural array expected"
        return
    macro, rows, cols = mapping
    assert dut.g_macros.ROWS.value.to_unsigned() == rows
    assert dut.g_macros.COLS.value.to_unsigned() == cols
    assert hasattr(dut.g_macros.g_row[0].g_col[0], macro), f"{macro} expected"


@cocotb.test()
async def random_access(dut):
    parameters, _, mapping = CONFIGS[os.environ["RAM_CONFIG"]]
    width = parameters["WIDTH"]
    depth = parameters["DEPTH"]
    check_mapping(dut, mapping)

    Clock(dut.i_clk, 10, unit="ns").start()

    # fill, then a random mix of idle, write and read cycles
    operations = [("write", address) for address in range(depth)]
    for _ in range(3000):
        kind = random.choices(["idle", "write", "read"], weights=[1, 2, 3])[0]
        operations.append((kind, random.randrange(depth)))

    memory = {}
    expected = None
    reads = 0
    for kind, address in operations:
        await FallingEdge(dut.i_clk)
        data = random.getrandbits(width)
        dut.i_en.value = int(kind != "idle")
        dut.i_we.value = int(kind == "write")
        dut.i_addr.value = address
        dut.i_wdata.value = data

        await ReadOnly()
        if expected is not None:
            assert dut.o_rdata.value.to_unsigned() == expected, "read data changed before the clock edge"

        await RisingEdge(dut.i_clk)
        await ReadOnly()
        if kind == "read":
            expected = memory[address]
            reads += 1
        elif kind == "write":
            memory[address] = data
        if expected is not None:
            actual = dut.o_rdata.value.to_unsigned()
            assert actual == expected, f"{kind} of {address}: read data {actual:#x}, expected {expected:#x}"

    assert reads > 1000


@pytest.mark.parametrize("config", CONFIGS)
def test_common_ram_1p(config):
    parameters, defines, _ = CONFIGS[config]
    sources = ["rtl/common/mbst_pkg.sv", "rtl/common/mbst_ram_1p.sv"] + (list(MACRO_MODELS) if defines else [])
    run(
        __file__,
        toplevel="mbst_ram_1p",
        sources=sources,
        parameters=parameters,
        defines=defines,
        env={"RAM_CONFIG": config},
    )
