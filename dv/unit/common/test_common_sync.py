import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from runner import run

WIDTH = 5
STAGES = 3
RESET_VALUE = 0b10110


@cocotb.test()
async def random_input_with_resets(dut):
    Clock(dut.i_clk, 10, unit="ns").start()

    # flop chain of the model, output last
    chain = None
    resets = 0
    for cycle in range(2000):
        await FallingEdge(dut.i_clk)
        reset = cycle < 2 or random.random() < 0.02
        data = random.getrandbits(WIDTH)
        dut.i_rst_n.value = int(not reset)
        dut.i_d.value = data

        await RisingEdge(dut.i_clk)
        await ReadOnly()
        if reset:
            chain = [RESET_VALUE] * STAGES
            resets += 1
        else:
            chain = [data] + chain[:-1]
        actual = dut.o_q.value.to_unsigned()
        assert actual == chain[-1], f"cycle {cycle}: output {actual:#x}, expected {chain[-1]:#x}"

    assert resets > 10


def test_common_sync():
    run(
        __file__,
        toplevel="mbst_sync",
        sources=["rtl/common/mbst_sync.sv"],
        parameters={"WIDTH": WIDTH, "STAGES": STAGES, "RESET_VALUE": f"{WIDTH}'d{RESET_VALUE}"},
    )
