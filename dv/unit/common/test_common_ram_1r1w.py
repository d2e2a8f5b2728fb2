import os
import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from runner import MACRO_MODELS, run

MACROS = {"MBST_ASAP7_MACROS": 1}

# parameters, defines, and the register file and tiling that the mapping must pick
CONFIGS = {
    "array": ({"WIDTH": 16, "DEPTH": 20}, {}, None),
    "macro_default": ({"WIDTH": 128, "DEPTH": 64}, MACROS, ("g_64x64", 1, 2)),
    "macro_tiled": ({"WIDTH": 20, "DEPTH": 300}, MACROS, ("g_32x46", 10, 1)),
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

    # fill, then random reads and writes, often to the same address
    operations = [(True, address, False, 0) for address in range(depth)]
    for _ in range(3000):
        write_address = random.randrange(depth)
        read_address = write_address if random.random() < 0.4 else random.randrange(depth)
        operations.append((random.random() < 0.6, write_address, random.random() < 0.6, read_address))

    memory = {}
    expected = None
    collisions = 0
    for write, write_address, read, read_address in operations:
        await FallingEdge(dut.i_clk)
        data = random.getrandbits(width)
        dut.i_we.value = int(write)
        dut.i_waddr.value = write_address
        dut.i_wdata.value = data
        dut.i_re.value = int(read)
        dut.i_raddr.value = read_address

        await ReadOnly()
        if expected is not None:
            assert dut.o_rdata.value.to_unsigned() == expected, "read data changed before the clock edge"

        await RisingEdge(dut.i_clk)
        await ReadOnly()
        if read:
            expected = memory[read_address]
            if write and write_address == read_address and data != expected:
                collisions += 1
        if write:
            memory[write_address] = data
        if expected is not None:
            actual = dut.o_rdata.value.to_unsigned()
            assert actual == expected, f"read of {read_address}: read data {actual:#x}, expected {expected:#x}"

    assert collisions > 100


@pytest.mark.parametrize("config", CONFIGS)
def test_common_ram_1r1w(config):
    parameters, defines, _ = CONFIGS[config]
    sources = ["rtl/common/mbst_pkg.sv", "rtl/common/mbst_ram_1r1w.sv"] + (list(MACRO_MODELS) if defines else [])
    run(
        __file__,
        toplevel="mbst_ram_1r1w",
        sources=sources,
        parameters=parameters,
        defines=defines,
        env={"RAM_CONFIG": config},
    )
