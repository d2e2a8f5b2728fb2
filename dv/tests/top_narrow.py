import logging
import time

import cocotb

from env import bootcheck, builds, offline
from env.bench import Bench
from env.builds import NARROW_ADDRESS_WIDTH
from env.narrow import narrow_bench
from env.scenario import MbistEntry, Scenario
from model import bira, image, march
from model import records as rec
from top_fuse import boot_chain_problems, collar_problems, macro_id, program_problems

CYCLE_NS = 2.5
GROUP = 6
WIDE_GROUP = 7
EDGE_GROUP = 9
# four operations a word against the ten of March C-, to keep the 1,024-word run short
SHORT_MARCH = (march.element("up", "w0"), march.element("up", "r0", "w1"), march.element("down", "r1"))
log = logging.getLogger("cocotb.top")


def load(words):
    return bira.load_fuses(words, address_width=rec.NARROW_BUILD.address_width)


class NarrowEntry(MbistEntry):
    """A march test whose macros take the repairs of a fuse load with the narrow row field."""

    def outcome(self, scenario, build, factories=None):
        microcode = dict(enumerate(self.program(), self.program_start)) if not self.builtin else {}
        test = march.MarchTest.from_desc(self.desc(), microcode)
        return march.mbist_test(
            self.macros(load(scenario.fuse_words).repairs, factories),
            test,
            retry=self.retry,
            repair_built=build.repair_en,
            program_fuses=scenario.fuse_program,
            group=self.group,
        )


def model(entry, scenario):
    """Both runs of the entry, with the macros it leaves behind."""
    test = march.MarchTest.from_desc(entry.desc(), {})
    macros = entry.macros(load(scenario.fuse_words).repairs)
    outcome = march.mbist_test(macros, test, retry=entry.retry, program_fuses=scenario.fuse_program, group=entry.group)
    outcome["memories"] = macros
    return outcome


def word(number, rows=(), columns=(), group=GROUP, **raw):
    """A sealed fuse word of a macro, spares as (slot, value) pairs; raw sets fields of empty
    slots."""
    repair = rec.Repair.empty(macro_id(group, number))
    for slot, row in rows:
        repair.rows[slot] = row
    for slot, column in columns:
        repair.columns[slot] = column
    return bira.seal(rec.REPAIR_LAYOUT.pack(repair.encode(), macro=repair.macro, **raw))


def row_cells(address, bits, value=1):
    return [march.stuck_at(address, bit, value) for bit in bits]


def column_cells(rows, bit, value=0, column_bits=1):
    return [march.stuck_at(row << column_bits, bit, value) for row in rows]


def row_check_scenario():
    """Valid spare rows with bit 10 or 11 set drop their words, beside good words with row 1023
    and with bit 11 set in the row of an empty slot. The macros of the dropped words take new
    repairs for the faults those words would have covered, and row 1023 of a 1,024-word macro
    is repaired by its fuse word."""
    scenario = Scenario()
    scenario.fuse_program = True
    scenario.fuse_words = [
        word(0, rows=[(0, 0x400)], columns=[(0, 20)]),
        word(2, rows=[(0, 0x3FF)], columns=[(1, 40)]),
        # the low ten bits name row 5, which a truncating compare would repair
        word(1, rows=[(1, 0x805)]),
        word(3, columns=[(2, 60)], row0=0xC00),
        word(0, rows=[(1, 0x3FF)], group=WIDE_GROUP),
    ]
    scenario.add(NarrowEntry(
        GROUP, first_macro=0, last_macro=4, address_bits=5, column_bits=1, latency=2, repair=True,
        background=rec.BG_CHECKERBOARD,
        faults={
            0: column_cells((1, 6, 11), 20),
            1: row_cells(5 << 1 | 1, (3, 33, 63, 93, 123)),
            2: column_cells((2, 9), 40, value=1) + row_cells(3 << 1, (7, 17, 27, 37, 47)),
            3: column_cells((4, 12), 60),
            4: [march.stuck_at(13, 101, 1)],
        },
    ))

    # the top row of a macro as large as the build allows, covered by its fuse spare row
    scenario.add(NarrowEntry(
        WIDE_GROUP, first_macro=0, last_macro=0, address_bits=NARROW_ADDRESS_WIDTH, column_bits=0, latency=1,
        repair=True, faults={0: row_cells(0x3FF, (0, 50, 100, 142, 143))},
    ))
    return scenario


@cocotb.test(timeout_time=100_000 * CYCLE_NS, timeout_unit="ns")
async def fuse_row_past_address_width(dut):
    """The fuse row check on a build with 10-bit memory addresses."""
    started = time.monotonic()
    scenario = row_check_scenario()
    fuses = load(scenario.fuse_words)
    outcomes = {index: model(entry, scenario) for index, entry in enumerate(scenario.entries)}
    bench = narrow_bench(Bench(dut, seed=91), NARROW_ADDRESS_WIDTH)
    bench.unmeasured_counter_clocks()
    problems = []

    # fuse load
    await offline.start(bench, scenario, fuse_program=True)
    await offline.wait_boot(bench, 20_000)
    fuse_status = await bench.fuses.wait_load(builds.BOOT_WATCHDOG_CYCLES)
    if fuse_status != {"done": 1, "corrupt": fuses.corrupt}:
        problems.append(f"FUSE_STATUS {fuse_status}, model {fuses.corrupt} corrupt words")
    if bench.fuses.accepted != scenario.fuse_words:
        problems.append("fuse words not all taken in order")
    await bench.until(lambda: all(chain is not None for chain in bench.memory.boot_chain), 8_000, "repair chains")
    problems += boot_chain_problems(bench, fuses)

    # march test over the macros, records and program requests
    await offline.wait_idle(bench, 100_000)
    extra = 1 << rec.FAULT_FUSE_CRC if fuses.fault else 0
    records, session_problems = await offline.finish_session(bench, scenario, scenario.expected(bench),
                                                             extra_sources=extra)
    problems += session_problems
    wanted = sum(len(outcome["fuse_programs"]) for outcome in outcomes.values())
    for _ in range(10):
        if len(bench.fuses.programs) >= wanted:
            break
        await bench.cycles(200)
    await bench.cycles(200)
    problems += program_problems(bench.fuses.programs, scenario, outcomes, bench.memory.macro_access)
    problems += collar_problems(bench, scenario, outcomes)

    for cycle, data in bench.fuses.programs:
        repair = rec.Repair.unpack(data)
        log.info("program request at %d: macro %d rows %s columns %s", cycle, repair.macro, repair.rows,
                 repair.columns)
    log.info("FUSE_STATUS %s, %d records, %d cycles, %.0f s", fuse_status, len(records), bench.cycle,
             time.monotonic() - started)
    offline.conclude(bench, problems)
    bench.check()


def edge_scenario():
    """A record at the build's width whose address bits are all column bits, on a macro with a
    stuck cell in its top word."""
    scenario = Scenario(rec.NARROW_BUILD)
    scenario.add(NarrowEntry(
        EDGE_GROUP, first_macro=3, last_macro=3, address_bits=NARROW_ADDRESS_WIDTH,
        column_bits=NARROW_ADDRESS_WIDTH, fast_row=True, background=rec.BG_CHECKERBOARD, builtin=False,
        elements=SHORT_MARCH, faults={3: [march.stuck_at(0x3FF, 77, 1)]},
    ))
    return scenario


def changed_images(scenario):
    """The edge record changed to ask for 11 and 12 address bits, and for one column bit more
    than its address bits, by name."""
    good = scenario.image()
    index = len(scenario.table_records())
    return {
        "11 address bits": image.set_payload_field(good, index, "address_bits", 11),
        "12 address bits": image.set_payload_field(good, index, "address_bits", 12),
        "11 column bits": image.set_payload_field(good, index, "column_bits", 11),
    }


async def refused_boots(bench, scenario, names):
    """Cold restarts with changed images, each refused in the model. BOOT_STATUS and
    FAULT_STATUS are compared with the model, and the built-in schedule must start."""
    problems = []
    bootcheck.configure_fallback_memories(bench)
    images = changed_images(scenario)
    for name in names:
        boot = scenario.boot(images[name])
        if not boot.fallback:
            problems.append(f"{name}: the model accepts this image")
            continue
        bench.memory.first_access[0] = None
        case_problems = await bootcheck.boot_case(bench, name, images[name], boot)
        problems += case_problems
        if case_problems:
            continue
        try:
            await bench.until(lambda: bench.memory.first_access[0] is not None, 4_000, f"{name}: fallback march")
        except AssertionError as error:
            problems.append(str(error))
    return problems


@cocotb.test(timeout_time=100_000 * CYCLE_NS, timeout_unit="ns")
async def address_bits_at_the_build_width(dut):
    """A march record of 10 address bits, all of them column bits, runs, and one column bit
    more selects the built-in schedule at boot."""
    scenario = edge_scenario()
    bench = narrow_bench(Bench(dut, seed=93, build=rec.NARROW_BUILD), NARROW_ADDRESS_WIDTH)
    bench.unmeasured_counter_clocks()

    # session of the edge record
    await offline.start(bench, scenario)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 40_000)
    _, problems = await offline.finish_session(bench, scenario, scenario.expected(bench))

    problems += await refused_boots(bench, scenario, ["11 column bits"])
    offline.conclude(bench, problems)
    bench.check()


@cocotb.test(timeout_time=100_000 * CYCLE_NS, timeout_unit="ns")
async def address_bits_past_the_build_width(dut):
    """March records of 11 and 12 address bits select the built-in schedule at boot, with the
    range cause at the record and the boot-fallback fault."""
    scenario = edge_scenario()
    bench = narrow_bench(Bench(dut, seed=95, build=rec.NARROW_BUILD), NARROW_ADDRESS_WIDTH)
    bench.unmeasured_counter_clocks()
    await bench.power_on(fuse_trim=scenario.fuse_trim)
    problems = await refused_boots(bench, scenario, ["11 address bits", "12 address bits"])
    offline.conclude(bench, problems)
    bench.check()
