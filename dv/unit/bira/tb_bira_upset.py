"""cocotb tests of the fuse load of mbst_bira with a repair RAM word upset between two words of
its macro."""

import cocotb
from cocotb.triggers import ClockCycles

from model import bira
from model import records as rec
from tb_bira import SRAM_POSITIONS, assert_clean, fuse_word, new_bench, random_repair

Repair = rec.Repair
# a RAM word holds the repair in its low REPAIR_W bits and the CRC above them
STORED_W = rec.REPAIR_W + 32
# a taken word is checked, compared and stored within the 6 cycles that o_fuse_ready is low
WORD_CYCLES = 6


def ram_word(dut, macro_id):
    return dut.g_repair.u_repair_ram.g_array.mem_r[macro_id]


def upset(dut, macro_id, bit):
    """Flip one bit of the word the repair RAM holds for a macro; returns the word before it."""
    cell = ram_word(dut, macro_id)
    before = cell.value.to_unsigned()
    cell.value = before ^ (1 << bit)
    return before


async def feed(bench, words, done=False):
    """Offer words to the unit and return once the last one has been stored."""
    bench.fuse_words += list(words)
    bench.fuse_done = done
    await bench.wait_for(lambda: bench.fuse_index >= len(bench.fuse_words), what="fuse words taken")
    await ClockCycles(bench.dut.i_clk, WORD_CYCLES + 2)


def superset(rng, repair):
    """The repair with one more spare row or column, as a later programming would give it."""
    later = repair.copy()
    if None in later.rows and (None not in later.columns or rng.random() < 0.5):
        later.rows[later.rows.index(None)] = rng.randrange(1 << 10)
    else:
        later.columns[later.columns.index(None)] = rng.randrange(rec.MEM_DATA_WIDTH)
    return later


def moved(rng, repair):
    """The repair with one of its spare columns moved to another bit."""
    later = repair.copy()
    slot = rng.choice([slot for slot, column in enumerate(later.columns) if column is not None])
    later.columns[slot] = (later.columns[slot] + 1 + rng.randrange(rec.MEM_DATA_WIDTH - 1)) % rec.MEM_DATA_WIDTH
    return later


def parity_cycles(bench):
    return [cycle for cycle, events in bench.fault_events if (events >> rec.FAULT_PARITY) & 1]


def corrupt_cycles(bench):
    return [cycle for cycle, events in bench.fault_events if (events >> rec.FAULT_FUSE_CRC) & 1]


@cocotb.test()
@cocotb.parametrize(seed=[41, 42, 43])
async def upset_between_words_of_a_macro(dut, seed):
    """Stored words of four macros are upset in the repair RAM during the load. The later word of
    one keeps every spare of the upset word, two later words move a spare, one of them followed
    by a third word, and the fourth macro gets no later word. Words of other macros and an
    ordinary pair of words are loaded beside them."""
    bench = await new_bench(dut, seed=seed)
    rng = bench.rng
    free = list(SRAM_POSITIONS)
    rng.shuffle(free)
    keeps, conflicts, third, alone, plain = (free.pop() for _ in range(5))
    others = [free.pop() for _ in range(12)]

    # first words, then the upsets
    shapes = {keeps: (1, 2), conflicts: (2, 2), third: (2, 2), alone: (1, 2), plain: (1, 2)}
    early = {macro_id: random_repair(rng, *shape) for macro_id, shape in shapes.items()}
    first = [fuse_word(macro_id, repair) for macro_id, repair in early.items()]
    first += [fuse_word(macro_id, random_repair(rng)) for macro_id in others[:6]]
    rng.shuffle(first)
    await feed(bench, first)
    assert not parity_cycles(bench), "parity fault before any upset"
    upset_bits = {macro_id: rng.randrange(STORED_W) for macro_id in (keeps, conflicts, third, alone)}
    for macro_id, bit in upset_bits.items():
        stored = upset(dut, macro_id, bit)
        assert stored & ((1 << rec.REPAIR_W) - 1) == early[macro_id].encode(), f"macro {macro_id}: RAM word differs"
    dut._log.info("upset bits %s", upset_bits)

    # later words
    later = {
        keeps: superset(rng, early[keeps]),
        conflicts: moved(rng, early[conflicts]),
        third: moved(rng, early[third]),
        plain: superset(rng, early[plain]),
    }
    last = superset(rng, later[third])
    second = [fuse_word(macro_id, repair) for macro_id, repair in later.items()]
    second += [fuse_word(macro_id, random_repair(rng)) for macro_id in others[6:]]
    rng.shuffle(second)
    taken = len(first)
    await feed(bench, second)
    await feed(bench, [fuse_word(third, last)], done=True)
    await bench.wait_for(lambda: int(dut.o_repair_ready.value), what="repair ready")
    words = first + second + [fuse_word(third, last)]
    assert [word for _, word in bench.fuse_accepted] == words

    # the load without the upsets, and the load with every upset word counted as no word
    load = bira.load_fuses(words)
    upset_words = {fuse_word(macro_id, early[macro_id]) for macro_id in (keeps, conflicts, third, alone)}
    without = bira.load_fuses([word for word in words if word not in upset_words])
    for reading in (load, without):
        assert reading.chain_word(keeps) == later[keeps].encode()
        assert reading.chain_word(third) == last.encode()
    assert load.chain_word(conflicts) == 0 and without.chain_word(conflicts) == later[conflicts].encode()
    assert without.corrupt == load.corrupt - 2

    problems = []
    collars = {}
    for group in range(rec.NUM_GROUPS):
        if len(bench.updates[group]) != 1:
            problems.append(f"group {group}: {len(bench.updates[group])} chain updates")
        for macro, word in enumerate(bench.collar_words(group)):
            collars[group * rec.GROUP_MACROS + macro] = word
    # an upset word counts as no word, so the conflicting word is loaded as the first and the
    # macro without a later word gets no repair
    for macro_id, word in collars.items():
        if word != without.chain_word(macro_id):
            model = Repair.unpack(without.chain_word(macro_id))
            problems.append(f"macro {macro_id}: collar {Repair.unpack(word)}, model {model}")
    if int(dut.o_fuse_bad_count.value) != without.corrupt:
        problems.append(f"corrupt count {int(dut.o_fuse_bad_count.value)}, expected {without.corrupt}")
    if len(corrupt_cycles(bench)) != without.corrupt:
        problems.append(f"{len(corrupt_cycles(bench))} corrupt-fuse faults, expected {without.corrupt}")

    # one parity fault at each read of an upset word: the three later words and the chain load
    accepted = {word: cycle for cycle, word in bench.fuse_accepted[taken:]}
    windows = [(accepted[fuse_word(macro_id, later[macro_id])], WORD_CYCLES + 2)
               for macro_id in (keeps, conflicts, third)]
    final = accepted[fuse_word(third, last)]
    windows.append((final, bench.cycle - final))
    seen = parity_cycles(bench)
    for start, length in windows:
        inside = [cycle for cycle in seen if start <= cycle <= start + length]
        if len(inside) != 1:
            problems.append(f"{len(inside)} parity faults in cycles {start} to {start + length}, expected 1")
    if len(seen) != len(windows):
        problems.append(f"parity faults at {seen}, expected {len(windows)}")
    if int(dut.o_fuse_load_done.value) != 1:
        problems.append("fuse load not done")
    assert not problems, "\n  ".join(problems)
    assert_clean(bench)
