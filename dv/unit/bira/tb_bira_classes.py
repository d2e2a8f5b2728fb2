"""cocotb test of mbst_bira built with other macro classes, position 0 of a group among them."""

import os

import cocotb
from cocotb.triggers import RisingEdge

from model import bira
from model import records as rec
from tb_bira import assert_clean, expected_run_outcome, fuse_word, new_bench, random_repair

Repair = rec.Repair
CLASSES = int(os.environ["BIRA_MACRO_CLASS"], 16)


def positions(group, kind):
    return [p for p in range(rec.GROUP_MACROS) if rec.macro_class(group, p, CLASSES) == kind]


@cocotb.test()
async def fuse_load_by_class(dut):
    """Fuse words for every position of four groups: those of register file and TCAM positions
    are corrupt, and the chains shift zeros for them, position 0 included."""
    bench = await new_bench(dut, seed=41)
    groups = range(4)
    words = [fuse_word(group * rec.GROUP_MACROS + p, random_repair(bench.rng, 1, 1))
             for group in groups for p in range(rec.GROUP_MACROS)]
    bench.rng.shuffle(words)
    load = bira.load_fuses(words, classes=CLASSES)
    others = sum(len(positions(group, rec.MACRO_REGFILE)) + len(positions(group, rec.MACRO_TCAM))
                 for group in groups)
    assert load.corrupt == others and set(load.reasons.values()) == {bira.FUSE_CLASS}

    await bench.load_fuses(words)
    assert int(dut.o_fuse_bad_count.value) == load.corrupt
    for group in groups:
        expected = [load.chain_word(group * rec.GROUP_MACROS + p) for p in range(rec.GROUP_MACROS)]
        assert bench.collar_words(group) == expected, f"group {group}: chain content differs"
    assert_clean(bench)


@cocotb.test()
async def repair_on_moved_positions(dut):
    """An SRAM at a position the default build gives a TCAM is repaired, verified and programmed,
    while the TCAM at position 0 stays out of the repair."""
    bench = await new_bench(dut, seed=42)
    await bench.load_fuses([])
    group, engine, column_bits = 0, 6, 1
    sram = max(positions(group, rec.MACRO_SRAM))
    tcam = min(positions(group, rec.MACRO_TCAM))
    assert rec.macro_class(group, sram) == rec.MACRO_TCAM and tcam == 0

    bench.fuse_program_enable = 1
    faults = {sram: [((5 << column_bits), 1 << 33)], tcam: [(3, rec.SEARCH_RESULT_LAYOUT.pack(hit=1, index=2))]}
    marks = {tcam: {"uncovered": 1, "search": 1}}
    result = bira.analyse(Repair.empty(), faults[sram], column_bits)
    answers, run_end = await bench.run_test(engine, group, faults, column_bits=column_bits, marks=marks)
    outcome, new_repair = expected_run_outcome([result], uncovered=True)
    assert answers[sram]["outcome"] == result.outcome == rec.REPAIR_REPAIRED
    assert run_end["outcome"] == outcome and run_end["new_repair"] == int(new_repair)
    collar = bench.collar_words(group)
    assert collar[sram] == result.repair.encode() and collar[tcam] == 0

    _, run_end = await bench.run_test(engine, group, {}, run=1, column_bits=column_bits)
    assert run_end["outcome"] == rec.REPAIR_REPAIRED
    await bench.wait_for(lambda: bench.programs, what="program request")
    for _ in range(100):
        await RisingEdge(dut.i_clk)
    assert len(bench.programs) == 1
    word = bench.programs[0][1]
    assert rec.REPAIR_LAYOUT.get(word, "macro") == sram and rec.repair_crc_ok(word)
    assert word & ((1 << rec.REPAIR_W) - 1) == result.repair.encode()
    assert_clean(bench)
