import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, First, RisingEdge, Timer



async def reset(dut, inputs, cycles=4):
    """Starts the 400 MHz clock with reset low and the given inputs at zero, and releases
    reset at the falling edge after the given number of cycles."""
    # Written before the first evaluation: a random clock of 1 at time 0 is seen as an
    # edge, which would check the assertions against the random state before reset.
    dut.i_clk.value = Immediate(0)
    dut.i_rst_n.value = Immediate(0)
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())
    for name in inputs:
        getattr(dut, name).value = 0
    for _ in range(cycles):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


def check_outputs(dut, cycle, expected):
    for name, value in expected.items():
        actual = int(getattr(dut, name).value)
        assert actual == value, f"cycle {cycle}: {name} is {actual:#x}, expected {value:#x}"


def lowest(bits):
    """Position of the lowest one of a nonzero value."""
    return (bits & -bits).bit_length() - 1


def word_changes(trace, key):
    """The first value of a signal and every later change, as (cycle, value)."""
    result = []
    previous = None
    for cycle, sample in enumerate(trace):
        value = sample[key]
        if value != previous or cycle == 0:
            result.append((cycle, value))
            previous = value
    return result


def bit_edges(changes, bit=None):
    result = []
    previous = None
    for cycle, word in changes:
        value = word if bit is None else (word >> bit) & 1
        if previous is not None and value != previous:
            result.append((cycle, value))
        previous = value
    return result


def edges(trace, key, bit=None):
    """Cycles at which a signal changes, with its new value."""
    return bit_edges(word_changes(trace, key), bit)


async def wait_count(clock, event, items, count, timeout_ps, message):
    """Returns at the clock edge after the list holds count entries. The event is set by
    whatever appends to the list."""
    timeout = Timer(timeout_ps, "ps")
    while len(items) < count:
        event.clear()
        if await First(event.wait(), timeout) is timeout:
            raise AssertionError(message)
    await RisingEdge(clock)
