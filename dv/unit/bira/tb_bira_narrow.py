"""cocotb test of the fuse word checks of mbst_bira built for 1,024-word macros of 72 bits."""

import cocotb

from model import bira
from model import records as rec
from tb_bira import assert_clean, fuse_word, new_bench

ADDRESS_BITS = 10
DATA_WIDTH = 72

Repair = rec.Repair


def repair(rows=(), columns=()):
    word = Repair.empty()
    for slot, row in rows:
        word.rows[slot] = row
    for slot, column in columns:
        word.columns[slot] = column
    return word


@cocotb.test()
async def spares_past_the_build(dut):
    """A valid row with a bit at or above MEM_ADDR_WIDTH and a valid column at or past
    MEM_DATA_WIDTH drop their word, and the largest values inside the build are loaded."""
    bench = await new_bench(dut, seed=31)
    kept = {
        0: repair(rows=[(0, (1 << ADDRESS_BITS) - 1)], columns=[(3, DATA_WIDTH - 1)]),
        1: repair(rows=[(1, 0)], columns=[(0, 0)]),
        2: repair(rows=[(0, 5)]),
    }
    dropped = {
        16: repair(rows=[(0, 1 << ADDRESS_BITS)]),
        17: repair(rows=[(0, 3), (1, (1 << rec.MEM_ADDR_WIDTH) - 1)]),
        18: repair(columns=[(2, DATA_WIDTH)]),
        19: repair(rows=[(1, 7)], columns=[(0, 1), (1, rec.MEM_DATA_WIDTH - 1)]),
        # a later word for a kept macro that is out of range leaves the stored word
        2: repair(rows=[(0, 5), (1, 1 << (ADDRESS_BITS + 1))]),
    }
    words = [fuse_word(macro_id, word) for macro_id, word in kept.items()]
    words += [fuse_word(macro_id, word) for macro_id, word in dropped.items()]
    await bench.load_fuses(words)
    load = bira.load_fuses(words, address_width=ADDRESS_BITS, data_width=DATA_WIDTH)
    assert load.corrupt == len(dropped)

    assert int(dut.o_fuse_bad_count.value) == load.corrupt
    crc_events = [cycle for cycle, events in bench.fault_events if (events >> rec.FAULT_FUSE_CRC) & 1]
    assert len(crc_events) == load.corrupt
    for group in (0, 1):
        expected = [load.chain_word(group * rec.GROUP_MACROS + macro) for macro in range(rec.GROUP_MACROS)]
        assert bench.collar_words(group) == expected, f"group {group}: chain content differs"
    assert_clean(bench)
