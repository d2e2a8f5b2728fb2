"""cocotb test of mbst_bira_crc against zlib."""

import random
import zlib

import cocotb
from cocotb.triggers import Timer

BYTES = 12


@cocotb.test()
async def crc_against_zlib(dut):
    """Single set bits, all ones, zero and random words."""
    rng = random.Random(3)
    words = [0, (1 << (8 * BYTES)) - 1]
    words += [1 << bit for bit in range(8 * BYTES)]
    words += [rng.getrandbits(8 * BYTES) for _ in range(2000)]
    for word in words:
        dut.i_data.value = word
        await Timer(1, unit="ns")
        expected = zlib.crc32(word.to_bytes(BYTES, "little"))
        assert int(dut.o_crc.value) == expected, f"data {word:024x}: {int(dut.o_crc.value):08x}, zlib {expected:08x}"
