import logging
from collections import Counter

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from env import builds, offline
from env.bench import Bench
from env.scenario import MbistEntry, Scenario
from env.scoreboard import compare
from model import bira, march
from model import records as rec
from top_fuse import boot_chain_problems, collar_problems, macro_id, model, program_problems, run_fuse_boot

CYCLE_NS = 2.5
log = logging.getLogger("cocotb.fuse_words")


def word(group, number, rows=(), columns=(), reserved_low=0, reserved_high=0, **raw):
    """A fuse word with spares given as (slot, value) pairs; raw sets fields of empty slots."""
    repair = rec.Repair.empty(macro_id(group, number))
    for slot, row in rows:
        repair.rows[slot] = row
    for slot, column in columns:
        repair.columns[slot] = column
    value = rec.REPAIR_LAYOUT.pack(repair.encode(), macro=repair.macro, reserved_low=reserved_low,
                                   reserved_high=reserved_high, **raw)
    return bira.seal(value)


def bad_crc(value):
    return value ^ 1 << 101


def row_cells(address, bits, value=1):
    return [march.stuck_at(address, bit, value) for bit in bits]


# reserved bits with a valid CRC

def reserved_scenario():
    """Words with reserved bits set and a good CRC are dropped like a word with a bad CRC, so
    the repair logic repairs their macros afresh, or, with repair off, the faults stay."""
    scenario = Scenario()
    scenario.fuse_program = True
    group = 3
    scenario.fuse_words = [
        word(group, 0, rows=[(0, 2)], reserved_low=1),
        word(group, 1, columns=[(0, 50)], reserved_high=1 << 23),
        word(group, 2, rows=[(1, 5)], reserved_low=2, reserved_high=1),
        word(group, 3, rows=[(0, 6)]),
        bad_crc(word(group, 4, columns=[(0, 9)])),
        word(4, 0, rows=[(0, 3)], reserved_high=1 << 10),
    ]
    scenario.add(MbistEntry(
        group, first_macro=0, last_macro=4, address_bits=5, column_bits=1, latency=2, repair=True,
        faults={
            0: row_cells(2 << 1, (1, 20, 40, 60, 80)),
            1: [march.stuck_at(7, 50, 1)],
            2: row_cells(5 << 1 | 1, (3, 33, 63, 93, 123)),
            3: row_cells(6 << 1, (4, 14, 24, 34, 44)),
            4: [march.stuck_at(3, 9, 0)],
        },
    ))
    scenario.add(MbistEntry(4, first_macro=0, last_macro=0, address_bits=5, column_bits=1, latency=1,
                            faults={0: row_cells(3 << 1, (7, 8))}))
    notes = {0: "reserved bits, repaired afresh", 1: "reserved bits, repair off"}
    return scenario, notes


# spare columns at or past the data width

NARROW_WIDTH = 64


def column_scenario():
    """Valid spare columns of bit 144 or more drop their word. A column past the data width of
    a narrower test is loaded and takes a spare, and slots whose valid bit is clear, or that
    name one column twice, are kept as they are."""
    scenario = Scenario()
    scenario.fuse_program = True
    group = 5
    scenario.fuse_words = [
        word(group, 0, columns=[(0, 144)]),
        word(group, 1, columns=[(1, 255)]),
        word(group, 2, rows=[(0, 1)], columns=[(3, 200)]),
        word(group, 3, columns=[(2, 143)]),
        word(group, 4, columns=[(0, 20)], col1=255, row0=0xABC, col3=201),
        word(group, 5, columns=[(0, 30), (1, 30)]),
        word(6, 1, columns=[(0, 100)]),
    ]
    scenario.add(MbistEntry(
        group, first_macro=0, last_macro=5, address_bits=5, column_bits=1, latency=3, repair=True,
        background=rec.BG_COLUMN_STRIPE,
        faults={
            0: [march.stuck_at(12, 100, 1)],
            1: [march.stuck_at(13, 101, 0)],
            2: row_cells(1 << 1, (5, 6, 7, 8, 9)),
            3: [march.stuck_at(4, 143, 1)],
            4: [march.stuck_at(9, 20, 1)],
            5: [march.stuck_at(2, 30, 0), march.stuck_at(17, 1, 1), march.stuck_at(21, 2, 1), march.stuck_at(25, 3, 1)],
        },
    ))
    # six cells in six rows and six bits need two rows and four columns, and one column is taken
    cells = [march.stuck_at(row << 1, bit, 1) for row, bit in zip((1, 3, 5, 7, 9, 11), (2, 9, 17, 30, 41, 55))]
    scenario.add(MbistEntry(6, first_macro=0, last_macro=1, address_bits=5, column_bits=1, latency=1, repair=True,
                            data_width=NARROW_WIDTH, faults={1: cells}))
    notes = {0: "columns at and past 144", 1: "column past a narrow width"}
    return scenario, notes


# spare rows past the macro's words

def row_scenario():
    """The row field is as wide as the address in the default build, so no row drops its word.
    A valid row past the last row of a 16-row macro is loaded, takes a spare row and matches no
    address the macro uses."""
    scenario = Scenario()
    scenario.fuse_program = True
    group = 7
    scenario.fuse_words = [
        word(group, 0, rows=[(0, 100)]),
        word(group, 1, rows=[(0, 4095), (1, 3)]),
        word(group, 2, rows=[(0, 16)]),
    ]
    # two rows of five bits need both spare rows, and one is taken by the row past the macro
    scenario.add(MbistEntry(
        group, first_macro=0, last_macro=1, address_bits=5, column_bits=1, latency=2, repair=True,
        faults={0: row_cells(2 << 1, (1, 2, 3, 4, 5)) + row_cells(9 << 1 | 1, (11, 12, 13, 14, 15)),
                1: row_cells(3 << 1, (20, 21, 22, 23, 24))},
    ))
    scenario.add(MbistEntry(group, first_macro=2, last_macro=2, address_bits=5, column_bits=1, latency=2, repair=True,
                            faults={2: row_cells(0, (30, 31, 32, 33, 34))}))
    scenario.share_faults()
    notes = {0: "row past the macro, unrepairable", 1: "row past the macro, repaired"}
    return scenario, notes


# two words for one macro

def two_words_scenario():
    """Pairs of words for one macro, interleaved with words of other macros: a later word that
    keeps the earlier spares replaces it, and one that loses, moves or changes a spare clears
    both and counts as corrupt. A word after a cleared one is loaded, and a later word with a
    bad CRC leaves the earlier one."""
    scenario = Scenario()
    scenario.fuse_program = True
    group = 8
    scenario.fuse_words = [
        word(group, 0, rows=[(0, 3)]),
        word(group, 1, columns=[(0, 10)]),
        word(group, 2, columns=[(0, 11)]),
        word(group, 3, columns=[(0, 13)]),
        word(group, 4, rows=[(1, 7)]),
        word(group, 5, columns=[(0, 15)]),
        word(group, 0, rows=[(0, 3)], columns=[(0, 20)]),
        word(group, 1, rows=[(0, 4)]),
        word(group, 3, columns=[(0, 13)]),
        word(group, 2, columns=[(1, 11)]),
        bad_crc(word(group, 4, rows=[(1, 7), (0, 8)])),
        word(group, 5, columns=[(0, 16)]),
        word(group, 2, columns=[(2, 12)]),
    ]
    scenario.add(MbistEntry(
        group, first_macro=0, last_macro=5, address_bits=5, column_bits=1, latency=1, repair=True,
        background=rec.BG_ROW_STRIPE,
        faults={
            0: row_cells(3 << 1 | 1, (1, 2, 3, 4, 5)) + [march.stuck_at(20, 20, 1)],
            1: [march.stuck_at(5, 10, 1)] + row_cells(4 << 1, (40, 41, 42, 43, 44)),
            2: [march.stuck_at(6, 11, 1), march.stuck_at(7, 12, 0)],
            3: [march.stuck_at(8, 13, 1)],
            4: row_cells(7 << 1, (50, 51, 52, 53, 54)),
            5: [march.stuck_at(9, 15, 1), march.stuck_at(10, 16, 1)],
        },
    ))
    notes = {0: "two words for one macro"}
    return scenario, notes


def field_repair_scenario():
    """A fuse-repaired macro with a new fault: the test programs the whole word, and after a
    cold reset the fuse controller sends the earlier word and the new one."""
    scenario = Scenario()
    scenario.fuse_program = True
    group = 9
    scenario.fuse_words = [word(group, 2, rows=[(0, 5)]), word(group, 0, columns=[(1, 60)])]
    scenario.add(MbistEntry(
        group, first_macro=1, last_macro=3, address_bits=5, column_bits=1, latency=2, repair=True,
        faults={2: row_cells(5 << 1, (1, 2, 3, 4, 5)) + [march.stuck_at(8 << 1 | 1, 77, 1)]},
    ))
    return scenario, {0: "field repair"}


# core reset while a program request waits, and FUSE_CTRL around the verifying run

def program_scenario(group=10, macros=(0, 1)):
    """A fuse-repaired macro with a new fault that the first run repairs, with fuse programming on."""
    scenario = Scenario()
    scenario.fuse_program = True
    scenario.fuse_words = [word(group, 1, rows=[(1, 9)])]
    scenario.add(MbistEntry(
        group, first_macro=macros[0], last_macro=macros[1], address_bits=6, column_bits=2, latency=1, repair=True,
        faults={1: [march.stuck_at(22, 99, 1), march.stuck_at(9 << 2 | 3, 7, 0)]},
    ))
    return scenario


def check_boot(bench, scenario, status, problems):
    fuses = bira.load_fuses(scenario.fuse_words)
    if status != {"done": 1, "corrupt": fuses.corrupt}:
        problems.append(f"FUSE_STATUS {status}, model {fuses.corrupt} corrupt words")
    if bench.fuses.accepted != scenario.fuse_words:
        problems.append("fuse words not all taken in order")
    problems += boot_chain_problems(bench, fuses)
    return fuses


async def boot_and_check(bench, scenario, problems):
    await offline.wait_boot(bench, 20_000)
    fuse_status = await bench.fuses.wait_load(builds.BOOT_WATCHDOG_CYCLES)
    await bench.until(lambda: all(chain is not None for chain in bench.memory.boot_chain), 8_000, "repair chains")
    return check_boot(bench, scenario, fuse_status, problems)


async def session_and_check(bench, scenario, fuses, problems, programs_before=0):
    """The off-line session's records, faults and partition release, then the program requests
    of the session and the collars against the model."""
    outcomes = {index: model(entry, scenario) for index, entry in enumerate(scenario.entries)}
    await offline.wait_idle(bench, 200_000)
    extra = 1 << rec.FAULT_FUSE_CRC if fuses.fault else 0
    _, session_problems = await offline.finish_session(bench, scenario, scenario.expected(bench), extra_sources=extra)
    problems += session_problems
    wanted = sum(len(outcome["fuse_programs"]) for outcome in outcomes.values())
    for _ in range(10):
        if len(bench.fuses.programs) - programs_before >= wanted:
            break
        await bench.cycles(200)
    await bench.cycles(200)
    problems += program_problems(bench.fuses.programs[programs_before:], scenario, outcomes, bench.memory.macro_access)
    problems += collar_problems(bench, scenario, outcomes)
    return outcomes


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def reserved_bits_with_valid_crc(dut):
    """Reserved bits set in words with a good CRC: each word is corrupt and changes no repair."""
    scenario, notes = reserved_scenario()
    await run_fuse_boot(dut, scenario, notes, seed=71)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def spare_column_past_data_width(dut):
    """Spare columns at or past bit 144 drop their words; one past a narrower test's width is kept."""
    scenario, notes = column_scenario()
    await run_fuse_boot(dut, scenario, notes, seed=72)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def spare_row_past_macro_words(dut):
    """Spare rows past a small macro's last row are loaded, take a spare and repair nothing."""
    scenario, notes = row_scenario()
    await run_fuse_boot(dut, scenario, notes, seed=73)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def two_words_for_one_macro(dut):
    """Two or three words for one macro in one load, replaced or cleared as the model says."""
    scenario, notes = two_words_scenario()
    await run_fuse_boot(dut, scenario, notes, seed=74)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def fuse_load_after_boot(dut):
    """The fuse controller sends its words hundreds of cycles apart, so the load still runs when
    BOOT_STATUS reads done and the off-line session waits for it and the chain shift."""
    scenario, notes = two_words_scenario()
    await run_fuse_boot(dut, scenario, notes, seed=78, fuse_gap=(300, 400))


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def field_repair_second_word(dut):
    """The word programmed after a field repair joins the earlier word of its macro in the fuse
    controller. After a cold reset the later word replaces the earlier one, the collar holds it,
    and the test passes without a new repair or program request."""
    scenario, _ = field_repair_scenario()
    bench = Bench(dut, seed=75)
    bench.unmeasured_counter_clocks()
    bench.fuses.burn = True
    problems = []
    await offline.start(bench, scenario, fuse_program=True)
    fuses = await boot_and_check(bench, scenario, problems)
    outcomes = await session_and_check(bench, scenario, fuses, problems)
    [programmed] = outcomes[0]["fuse_programs"]
    if bench.fuses.words != scenario.fuse_words + [programmed]:
        problems.append(f"fuse controller holds {len(bench.fuses.words)} words after the session, expected the "
                        f"{len(scenario.fuse_words)} loaded and the programmed one")
    offline.conclude(bench, problems)

    # the next boot loads both words of the macro
    scenario.fuse_words = list(bench.fuses.words)
    outcome = model(scenario.entries[0], scenario)
    assert outcome["status"] == rec.STATUS_PASS and not outcome["fuse_programs"], "the model repairs again"
    await bench.core_reset()
    await bench.apb.unlock()
    await bench.apb.write(rec.REG_FAULT_IRQ_EN, offline.SESSION_DONE_IRQ)
    await bench.apb.write(rec.REG_FUSE_CTRL, 1)
    programs = len(bench.fuses.programs)
    fuses = await boot_and_check(bench, scenario, problems)
    if fuses.stored[rec.Repair.unpack(programmed).macro] != programmed:
        problems.append("the model does not load the programmed word")
    await session_and_check(bench, scenario, fuses, problems, programs)
    offline.conclude(bench, problems)
    bench.check()


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def core_reset_while_program_waits(dut):
    """A core reset while a program request waits for its ready: o_fuse_prog_valid is low from
    the first rising edge with i_rst_n low and nothing is programmed. The next boot loads only
    the earlier word, the test repairs the macro again, and its request is then taken."""
    scenario = program_scenario()
    bench = Bench(dut, seed=76)
    bench.unmeasured_counter_clocks()
    bench.fuses.hold_ready = True
    problems = []
    await offline.start(bench, scenario, fuse_program=True)
    fuses = await boot_and_check(bench, scenario, problems)
    outcome = model(scenario.entries[0], scenario)
    [programmed] = outcome["fuse_programs"]
    await bench.until(lambda: int(dut.o_fuse_prog_valid.value), 100_000, "fuse program request")
    await offline.wait_idle(bench, 20_000)
    problems += compare(await bench.apb.drain(), scenario.expected(bench))
    if not int(dut.o_fuse_prog_valid.value):
        problems.append("the program request stopped waiting before the reset")
    seen = dut.o_fuse_prog_data.value.to_unsigned()
    if seen != programmed:
        problems.append(f"program request {seen:#034x}, model {programmed:#034x}")

    # reset while the request waits
    await RisingEdge(dut.i_clk)
    bench._set_core_reset(0)
    await FallingEdge(dut.i_clk)
    if not int(dut.o_fuse_prog_valid.value):
        problems.append("o_fuse_prog_valid fell before the first rising edge with i_rst_n low")
    await FallingEdge(dut.i_clk)
    if int(dut.o_fuse_prog_valid.value):
        problems.append("o_fuse_prog_valid high after the first rising edge with i_rst_n low")
    await bench.cycles(3)
    await RisingEdge(dut.i_clk)
    bench._set_core_reset(1)
    bench.fuses.hold_ready = False
    await bench.apb.unlock()
    await bench.apb.write(rec.REG_FAULT_IRQ_EN, offline.SESSION_DONE_IRQ)
    await bench.apb.write(rec.REG_FUSE_CTRL, 1)
    if [data for _, data in bench.fuses.withdrawn] != [programmed]:
        problems.append(f"withdrawn requests {bench.fuses.withdrawn}, expected the one that waited")
    if bench.fuses.programs:
        problems.append(f"requests {bench.fuses.programs} programmed across the reset")

    # the next boot has the earlier word only, and the test repairs and requests again
    fuses = await boot_and_check(bench, scenario, problems)
    held = bench.memory.active[10][1]
    earlier = rec.Repair.unpack(scenario.fuse_words[0])
    if (held.rows, held.columns) != (earlier.rows, earlier.columns):
        problems.append(f"collar of the macro holds {held} after the reset, the fuse word gives {earlier}")
    await session_and_check(bench, scenario, fuses, problems)
    if Counter(data for _, data in bench.fuses.programs) != Counter([programmed]):
        problems.append(f"programs {bench.fuses.programs}, expected the repeated request once")
    offline.conclude(bench, problems)
    bench.check()


FUSE_CTRL_CASES = ("before", "during", "after", "cleared_during", "cleared_after")


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(case=FUSE_CTRL_CASES)
async def fuse_ctrl_around_verifying_run(dut, case):
    """FUSE_CTRL written in the first run, in the verifying run, or after the record is in the
    queue. The enable is read when the verifying run's end is taken, so an earlier write decides
    the test and a later one does not. A request already released is sent even when the enable
    is cleared before the fuse controller takes it."""
    group = 10
    scenario = program_scenario(group, macros=(0, 7))
    enabled_first = case.startswith("cleared")
    bench = Bench(dut, seed=77)
    bench.unmeasured_counter_clocks()
    bench.fuses.hold_ready = case == "cleared_after"
    problems = []
    await offline.start(bench, scenario, fuse_program=enabled_first)
    fuses = await boot_and_check(bench, scenario, problems)
    boot_updates = len(bench.memory.updates[group])

    if case == "before":
        await bench.until(lambda: bench.memory.first_access[group] is not None, 20_000, "first run")
        await bench.cycles(100)
        await bench.apb.write(rec.REG_FUSE_CTRL, 1)
        if len(bench.memory.updates[group]) > boot_updates:
            problems.append("the write came after the first run")
    elif case in ("during", "cleared_during"):
        await bench.until(lambda: len(bench.memory.updates[group]) > boot_updates, 60_000, "repair chain update")
        await bench.cycles(300)
        await bench.apb.write(rec.REG_FUSE_CTRL, int(case == "during"))
    else:
        await bench.until(lambda: len(bench.memory.updates[group]) > boot_updates, 60_000, "repair chain update")
        for _ in range(200):
            if rec.RQ_STATUS_LAYOUT.unpack(await bench.apb.read(rec.REG_RQ_STATUS))["level"]:
                break
            await bench.cycles(50)
        else:
            problems.append("the record never reached the result queue")
        await bench.apb.write(rec.REG_FUSE_CTRL, int(case == "after"))
        if case == "cleared_after" and not int(dut.o_fuse_prog_valid.value):
            problems.append("no program request waits when the enable is cleared")
        if case == "cleared_after":
            await bench.cycles(200)
            bench.fuses.hold_ready = False
    written = bench.cycle

    outcome = model(scenario.entries[0], scenario)
    [programmed] = outcome["fuse_programs"]
    scenario.fuse_program = case in ("before", "during", "cleared_after")
    await session_and_check(bench, scenario, fuses, problems)
    if case in ("during", "cleared_during") and bench.memory.last_access[group] < written + 2:
        problems.append(f"the write at {written} came after the verifying run's last access at "
                        f"{bench.memory.last_access[group]}")
    programs = [data for _, data in bench.fuses.programs]
    wanted = [programmed] if scenario.fuse_program else []
    if programs != wanted:
        problems.append(f"programs {[hex(data) for data in programs]}, expected {[hex(data) for data in wanted]}")
    offline.conclude(bench, problems)
    bench.check()
