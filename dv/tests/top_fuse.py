import logging
import random
import zlib
from collections import Counter

import cocotb

from env import offline
from env.bench import Bench
from env.scenario import MbistEntry, Scenario
from model import bira, image, march
from model import records as rec
from top_memory_faults import BACKGROUND_NAMES, Geometry, place, variants

CYCLE_NS = 2.5
CASE_SEED = 5151
DRAW_LIMIT = 200
log = logging.getLogger("cocotb.top")

# Ends on w1, so the verifying run starts from inverted data and its first element makes
# transitions that the first run, starting from the power-on contents, need not make.
INVERTED_END = (
    march.element("up", "w0"),
    march.element("up", "r0", "w1"),
    march.element("down", "r1", "w0"),
    march.element("up", "r0", "w1"),
)


def macro_id(group, number):
    return group * rec.GROUP_MACROS + number


def unrepairable_cells(column_bits, rows=(1, 3, 6), low_bit=5):
    """Five failing bits in each of three rows: every row must take a spare row, and the third
    finds none left."""
    return [march.stuck_at(row << column_bits, low_bit + 7 * bit, 1) for row in rows for bit in range(5)]


def model(entry, scenario):
    """Both runs of an entry in the model, with the macros it leaves behind."""
    microcode = {entry.program_start + index: word for index, word in enumerate(entry.program())}
    test = march.MarchTest.from_desc(entry.desc(), microcode)
    macros = entry.macros(bira.load_fuses(scenario.fuse_words).repairs)
    outcome = march.mbist_test(
        macros, test, retry=entry.retry, program_fuses=scenario.fuse_program, group=entry.group
    )
    outcome["memories"] = macros
    return outcome


# groups 0 to 11 each hold three fault class variants, one per block of four macros
CLASS_GROUPS = 12
BLOCK_MACROS = 4


def class_geometry(group):
    return Geometry(5 + group % 2, group % 3, 1 + group % 3, seed=2000 + group)


def repairable_entry(rng, group, block, variant, scenario):
    """An entry whose faulty macro, in its own block of four macros, takes a new repair that the
    verifying run passes; the placement is drawn again until the model says so."""
    geometry = class_geometry(group)
    low = BLOCK_MACROS * block
    for _ in range(DRAW_LIMIT):
        number = low + rng.randrange(1, 3)
        width = rec.MEM_DATA_WIDTH if rng.random() < 0.5 else rng.randrange(16, rec.MEM_DATA_WIDTH)
        entry = MbistEntry(
            group,
            first_macro=number - rng.randrange(2),
            last_macro=number + rng.randrange(2),
            address_bits=geometry.address_bits,
            column_bits=geometry.column_bits,
            fast_row=rng.random() < 0.5,
            background=rng.randrange(4),
            data_width=width,
            latency=geometry.latency,
            repair=True,
            retry=rng.random() < 0.3,
            faults={number: [place(rng, variant, geometry, width)]},
            memory_seed=geometry.seed,
        )
        outcome = model(entry, scenario)
        if outcome["status"] == rec.STATUS_RETRIED and len(outcome["fuse_programs"]) == 1:
            return entry
    raise AssertionError(f"no repairable placement of {variant.name} in {DRAW_LIMIT} draws")


def variant_note(variant):
    return f"{variant.name} {variant.direction} {variant.distance}".replace(" -", "")


def verifying_run_entry(rng, group, scenario):
    """A stuck cell that the first run repairs, and an idempotent coupling fault triggered by
    the falling aggressor that only the verifying run sets off."""
    address_bits, column_bits = 5, 1
    words = 1 << address_bits
    for _ in range(DRAW_LIMIT):
        stuck = march.stuck_at(rng.randrange(words), rng.randrange(rec.MEM_DATA_WIDTH), rng.randrange(2))
        victim = rng.randrange(words - 1)
        aggressor = rng.randrange(victim + 1, words)
        if stuck.cell[0] in (victim, aggressor):
            continue
        coupling = march.coupling_idempotent(
            (aggressor, rng.randrange(rec.MEM_DATA_WIDTH)),
            (victim, rng.randrange(rec.MEM_DATA_WIDTH)),
            rising=False,
            value=1,
        )
        entry = MbistEntry(
            group,
            first_macro=0,
            last_macro=1,
            address_bits=address_bits,
            column_bits=column_bits,
            latency=2,
            repair=True,
            builtin=False,
            elements=INVERTED_END,
            program_start=0,
            faults={1: [stuck, coupling]},
            memory_seed=rng.randrange(1 << 16),
        )
        outcome = model(entry, scenario)
        first, second = outcome["run_results"]
        first_addresses = {read.address for read in first.run.failures}
        if (
            first.new_repair
            and victim not in first_addresses
            and victim in {read.address for read in second.run.failures}
        ):
            return entry
    raise AssertionError(f"no coupling fault found by the verifying run alone in {DRAW_LIMIT} draws")


def program_scenario():
    """Fuse programming on, no fuse words. Groups 0 to 11 hold every variant of every fault
    class of the SRAM model (class, trigger, direction and distance), each repairable in a test
    of its own, three tests to a group. Group 12 holds an unrepairable macro, group 13 a
    repairable and an unrepairable macro in one test, group 14 a fault that only the verifying
    run finds, and group 15 two repairable macros in one test."""
    rng = random.Random(CASE_SEED)
    scenario = Scenario()
    scenario.fuse_program = True
    notes = {}
    every = variants()
    assert len(every) == 3 * CLASS_GROUPS
    placed = {}
    for number, variant in enumerate(every):
        group, block = number % CLASS_GROUPS, number // CLASS_GROUPS
        placed[number] = (repairable_entry(rng, group, block, variant, scenario), variant_note(variant))

    for number in sorted(placed):
        entry, note = placed[number]
        notes[scenario.add(entry)] = note
    scenario.share_faults()

    notes[scenario.add(MbistEntry(
        12, first_macro=0, last_macro=2, address_bits=5, column_bits=1, latency=3, repair=True, retry=True,
        faults={1: unrepairable_cells(1)},
    ))] = "unrepairable"
    notes[scenario.add(MbistEntry(
        13, first_macro=0, last_macro=2, address_bits=5, column_bits=2, latency=1, repair=True,
        background=rec.BG_CHECKERBOARD, faults={0: [march.stuck_at(9, 77, 0)], 2: unrepairable_cells(2, low_bit=40)},
    ))] = "repairable and unrepairable"
    notes[scenario.add(verifying_run_entry(rng, 14, scenario))] = "found by the verifying run"
    notes[scenario.add(MbistEntry(
        15, first_macro=3, last_macro=5, address_bits=6, column_bits=2, latency=2, repair=True,
        faults={
            3: [march.transition(0x21, 130, rising=True)],
            5: [march.stuck_at(row << 2 | 1, bit, 1) for row in (4, 9) for bit in (60, 61, 62, 63, 64)],
        },
    ))] = "two repaired macros"
    return scenario, notes


def soft_repair_scenario():
    """Fuse programming on, with valid and corrupt fuse words loaded at boot."""
    scenario = Scenario()
    scenario.fuse_program = True
    words = []

    # faults covered by the fuse spares pass, and nothing new is programmed
    group = 2
    words += [
        image.fuse_word(macro_id(group, 0), rows=[3], columns=[12]),
        image.fuse_word(macro_id(group, 1), columns=[0, 143, 70]),
        image.fuse_word(macro_id(group, 2), rows=[1, 6]),
    ]
    scenario.add(MbistEntry(
        group, first_macro=0, last_macro=3, address_bits=5, column_bits=2, latency=2, repair=True,
        background=rec.BG_ROW_STRIPE,
        faults={
            0: [march.stuck_at(3 << 2 | 2, 90, 1), march.stuck_at(17, 12, 0)],
            1: [march.stuck_at(4, 0, 1), march.transition(20, 143, rising=False), march.stuck_at(30, 70, 0)],
        },
    ))

    # a corrupt word gives its macro no repair, so the repair logic repairs it afresh
    group = 5
    words.append(image.corrupt_fuse_crc(image.fuse_word(macro_id(group, 1), rows=[4])))
    scenario.add(MbistEntry(
        group, first_macro=0, last_macro=1, address_bits=5, column_bits=1, latency=1, repair=True,
        faults={1: [march.stuck_at(4 << 1, bit, 1) for bit in (3, 30, 60, 90, 120)]},
    ))

    # a new fault on a fuse-repaired macro: the programmed word keeps the fuse spares
    group = 7
    words.append(image.fuse_word(macro_id(group, 2), rows=[2], columns=[40]))
    scenario.add(MbistEntry(
        group, first_macro=2, last_macro=2, address_bits=6, column_bits=2, latency=3, repair=True, retry=True,
        fast_row=True, faults={2: [march.stuck_at(2 << 2 | 3, 100, 1), march.stuck_at(29, 90, 1)]},
    ))

    # Nine cells overflow the CAM of a fuse-repaired macro, and the fuse word stays. The next
    # macro starts with a clear CAM and takes a repair, which the failing verifying run drops.
    group = 9
    words.append(image.fuse_word(macro_id(group, 3), rows=[5], columns=[17]))
    cells = {1: (1, 2, 3), 2: (4, 5, 6), 7: (7, 8, 9)}
    overflow = [march.stuck_at(row << 2 | 3, bit, 1) for row, bits in cells.items() for bit in bits]
    overflow += [march.stuck_at(5 << 2, 44, 0), march.stuck_at(33, 17, 1)]
    scenario.add(MbistEntry(
        group, first_macro=2, last_macro=4, address_bits=6, column_bits=2, latency=2, repair=True,
        faults={3: overflow, 4: [march.stuck_at(50, 2, 1)]},
    ))

    # repair off in the record: a corrupt word leaves its fault, a valid one covers its own
    group = 11
    words += [
        image.fuse_word(macro_id(group, 0), rows=[7]),
        image.corrupt_fuse_crc(image.fuse_word(macro_id(group, 3), columns=[55])),
    ]
    scenario.add(MbistEntry(
        group, first_macro=0, last_macro=3, address_bits=5, column_bits=1, latency=3,
        faults={0: [march.stuck_at(7 << 1, 20, 1)], 3: [march.stuck_at(11, 55, 1)]},
    ))

    # a fuse word with gaps in its slots: the new row and column take the lowest empty ones
    group = 13
    words.append(rec.Repair([None, 9], [None, 30, None, 100], macro_id(group, 6)).pack())
    scenario.add(MbistEntry(
        group, first_macro=6, last_macro=6, address_bits=6, column_bits=2, latency=1, repair=True,
        background=rec.BG_COLUMN_STRIPE,
        faults={6: [march.stuck_at(3 << 2 | 1, bit, 0) for bit in (10, 20, 50, 51, 52)]
                + [march.stuck_at(12 << 2, 7, 1), march.stuck_at(9 << 2 | 2, 33, 1), march.stuck_at(5, 100, 0)]},
    ))

    # words for untested groups, the last SRAM position included, reach their collars only
    last_sram = max(number for number in range(rec.GROUP_MACROS) if rec.macro_class(15, number) == rec.MACRO_SRAM)
    words += [image.fuse_word(macro_id(0, 7), rows=[100], columns=[1]),
              image.fuse_word(macro_id(15, last_sram), rows=[4095, 0])]
    random.Random(CASE_SEED).shuffle(words)
    scenario.fuse_words = words
    notes = dict(enumerate(("covered by fuse", "corrupt fuse word", "fuse and new fault", "CAM overflow after fuse",
                            "fuses without repair", "fuse slots with gaps")))
    return scenario, notes


def describe(status, runs, detail):
    fields = rec.MBIST_DETAIL.unpack(detail)
    words = [f"{rec.STATUS_NAMES[status]}/{runs}"]
    if fields["fail_bits"]:
        words.append(f"m{fields['macro']} a{fields['address']:#04x} b{fields['low_bit']} n{fields['fail_bits']}")
    words.append(f"r{fields['repair']}" + ("o" if fields["cam_overflow"] else ""))
    return " ".join(words)


def program_problems(seen, scenario, outcomes, macro_access):
    """Each program request against the model: a good CRC, the reserved bits clear, issued after
    the last access of its test's verifying run, and the same words as the model, each exactly
    once."""
    problems = []
    verified = {}
    for index, outcome in outcomes.items():
        entry = scenario.entries[index]
        for word in outcome["fuse_programs"]:
            verified[word] = macro_access.get((entry.group, entry.last_macro))
    for cycle, word in seen:
        crc = zlib.crc32((word & ((1 << 96) - 1)).to_bytes(12, "little"))
        if word >> 96 != crc:
            problems.append(f"program word {word:#034x} carries CRC {word >> 96:#010x}, zlib gives {crc:#010x}")
        fields = rec.REPAIR_LAYOUT.unpack(word)
        if fields["reserved_low"] or fields["reserved_high"]:
            problems.append(f"program word {word:#034x} has reserved bits set")
        last = verified.get(word)
        if word in verified and (last is None or cycle <= last):
            problems.append(f"program request for macro {fields['macro']} at {cycle}, its test last accessed its "
                            f"macros at {last}")
    wanted = Counter(word for outcome in outcomes.values() for word in outcome["fuse_programs"])
    got = Counter(word for _, word in seen)
    for word in sorted(set(wanted) | set(got)):
        if wanted[word] != got[word]:
            repair = rec.Repair.unpack(word)
            problems.append(f"macro {repair.macro} word {word:#034x} ({repair.rows} {repair.columns}) programmed "
                            f"{got[word]} times, model {wanted[word]}")
    return problems


def boot_chain_problems(bench, fuses):
    """The 62-bit word that the first chain update of each group loads into every collar, against
    the word the fuse load stores for its macro."""
    problems = []
    for group in range(rec.NUM_GROUPS):
        chain = bench.memory.boot_chain[group]
        if chain is None:
            problems.append(f"group {group}: no repair chain update after the fuse load")
            continue
        for number in range(rec.GROUP_MACROS):
            seen = (chain >> (rec.REPAIR_W * number)) & ((1 << rec.REPAIR_W) - 1)
            want = fuses.chain_word(macro_id(group, number))
            if seen != want:
                problems.append(f"collar {macro_id(group, number)} loaded {seen:#018x} at boot, fuse load gives "
                                f"{want:#018x}")
    return problems


def collar_problems(bench, scenario, outcomes):
    """The collars of every tested macro against the repair the model leaves in it."""
    problems = []
    for index, entry in enumerate(scenario.entries):
        memories = outcomes[index]["memories"]
        for number in range(entry.first_macro, entry.last_macro + 1):
            active = bench.memory.active[entry.group][number]
            want = memories[number].repair
            if (active.rows, active.columns) != (want.rows, want.columns):
                problems.append(f"group {entry.group} macro {number} collar holds {active}, model {want}")
    return problems


async def run_fuse_boot(dut, scenario, notes, seed, program_delay=None):
    bench = Bench(dut, seed=seed)
    bench.unmeasured_counter_clocks()
    if program_delay:
        bench.fuses.program_delay = program_delay
    outcomes = {index: model(entry, scenario) for index, entry in enumerate(scenario.entries)}
    fuses = bira.load_fuses(scenario.fuse_words)
    await offline.start(bench, scenario, fuse_program=True)
    await offline.wait_boot(bench, 20_000)

    # soft repair at boot
    problems = []
    fuse_status = rec.FUSE_STATUS_LAYOUT.unpack(await bench.apb.read(rec.REG_FUSE_STATUS))
    if fuse_status != {"done": 1, "corrupt": fuses.corrupt}:
        problems.append(f"FUSE_STATUS {fuse_status}, model {fuses.corrupt} corrupt words")
    if bench.fuses.accepted != scenario.fuse_words:
        problems.append("fuse words not all taken in order")
    await bench.until(lambda: all(bench.memory.updates), 8_000, "repair chain updates")
    problems += boot_chain_problems(bench, fuses)

    await offline.wait_idle(bench, 200_000)
    expected = scenario.expected(bench)
    extra = 1 << rec.FAULT_FUSE_CRC if fuses.fault else 0
    records, session_problems = await offline.finish_session(bench, scenario, expected, extra_sources=extra)
    problems += session_problems
    requests = sum(len(outcome["fuse_programs"]) for outcome in outcomes.values())
    for _ in range(20):
        if len(bench.fuses.programs) >= requests:
            break
        await bench.cycles(500)
    await bench.cycles(500)
    if int(dut.o_fuse_prog_valid.value):
        problems.append("a fuse program request is still waiting at the end")

    problems += program_problems(bench.fuses.programs, scenario, outcomes, bench.memory.macro_access)
    problems += collar_problems(bench, scenario, outcomes)

    by_entry = {record.entry: record for record in records}
    log.info("%3s %-28s %-5s %-7s %-10s %-34s %s", "grp", "case", "retry", "macros", "background", "model", "rtl")
    for index, entry in enumerate(scenario.entries):
        outcome = outcomes[index]
        record = by_entry.get(index)
        log.info(
            "%3d %-28s %-5s %2d-%-4d %-10s %-34s %s", entry.group, notes[index], "yes" if entry.retry else "no",
            entry.first_macro, entry.last_macro, BACKGROUND_NAMES[entry.background],
            describe(outcome["status"], outcome["runs"], outcome["detail"]),
            describe(record.status, record.runs, record.detail) if record else "no record",
        )
    log.info("program requests %s", [(cycle, hex(word)) for cycle, word in bench.fuses.programs])
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def fuse_program_requests(dut):
    """With fuse programming on, every repair that its verifying run passes is programmed once,
    and nothing of a test that stays failed. The fuse controller takes each request late, so
    that requests of several engines wait together."""
    scenario, notes = program_scenario()
    await run_fuse_boot(dut, scenario, notes, seed=91, program_delay=(20, 90))


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def fuse_soft_repair(dut):
    """Valid and corrupt fuse words at boot, then march tests over the macros they repair."""
    scenario, notes = soft_repair_scenario()
    await run_fuse_boot(dut, scenario, notes, seed=92)
