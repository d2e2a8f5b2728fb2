import logging
import random
import time
from collections import Counter
from dataclasses import dataclass, replace

import cocotb

from env import offline
from env.bench import Bench
from env.scenario import Scenario
from model import image, march
from model import records as rec

CYCLE_NS = 2.5
CASE_SEED = 4242
MAX_CASES_PER_BOOT = 60
# the SRAM positions, which lead every group, split into four blocks
BLOCK_MACROS = 3
SRAM_MACROS = rec.DEFAULT_GROUP_CLASSES.count(rec.MACRO_SRAM)
assert set(rec.DEFAULT_GROUP_CLASSES[:SRAM_MACROS]) == {rec.MACRO_SRAM}
BLOCKS = SRAM_MACROS // BLOCK_MACROS
# the boot whose cases also run on the reduced build, one that draws every fault class
REDUCED_BOOT = 2
log = logging.getLogger("cocotb.top")

BACKGROUND_NAMES = ("solid", "checkerboard", "row stripe", "column stripe")

# The loaded programs also run mirrored, with every element in the opposite order, to cover
# both address orders. The built-in March C- has a fixed order.
BUILTIN = ("March C-", "up")
LOADED = {
    ("MATS+", "up"): march.MATS_PLUS,
    ("MATS+", "down"): march.mirror(march.MATS_PLUS),
    ("March X", "up"): march.MARCH_X,
    ("March X", "down"): march.mirror(march.MARCH_X),
    ("March SS", "up"): march.MARCH_SS,
    ("March SS", "down"): march.mirror(march.MARCH_SS),
}
PROGRAMS = (BUILTIN,) + tuple(LOADED)
STORE_BASE = 1


def program_starts():
    starts = {}
    address = STORE_BASE
    for key, elements in LOADED.items():
        starts[key] = address
        address += len(elements)
    return starts


def microcode_store():
    store = {}
    for key, start in program_starts().items():
        for offset, word in enumerate(march.encode_program(LOADED[key])):
            store[start + offset] = word
    return store


def elements_of(program):
    return march.MARCH_C_MINUS if program == BUILTIN else LOADED[program]


@dataclass(frozen=True)
class Variant:
    family: str
    trigger: str = "-"
    value: int = None
    direction: str = "-"
    distance: str = "-"

    @property
    def name(self):
        words = [self.family]
        if self.trigger != "-":
            words.append(self.trigger)
        if self.value is not None:
            words.append(str(self.value))
        return " ".join(words)


def variants():
    """Every fault class of the SRAM model, with both directions and distances of the
    two-cell classes."""
    result = [Variant("SAF", value=0), Variant("SAF", value=1), Variant("TF", "up"), Variant("TF", "down")]
    placements = [(direction, distance) for direction in ("below", "above") for distance in ("near", "far")]
    for direction, distance in placements:
        for trigger in ("up", "down"):
            result.append(Variant("CFin", trigger, None, direction, distance))
            for value in (0, 1):
                result.append(Variant("CFid", trigger, value, direction, distance))
        for kind in ("other", "both"):
            result.append(Variant("AF", kind, None, direction, distance))
    return result


@dataclass(frozen=True)
class Geometry:
    address_bits: int
    column_bits: int
    latency: int
    seed: int

    @property
    def words(self):
        return 1 << self.address_bits


@dataclass
class Case:
    number: int
    variant: Variant
    program: tuple
    fast_row: bool = False
    background: int = rec.BG_SOLID
    data_width: int = rec.MEM_DATA_WIDTH
    retry: bool = False
    repair: bool = False
    boot: int = 0
    entry: int = 0
    group: int = 0
    macro: int = 0
    first_macro: int = 0
    last_macro: int = 0
    geometry: Geometry = None
    fault: march.Fault = None

    def march_test(self):
        return march.MarchTest(
            first_macro=self.first_macro,
            last_macro=self.last_macro,
            address_bits=self.geometry.address_bits,
            column_bits=self.geometry.column_bits,
            fast_row=self.fast_row,
            background=self.background,
            data_width=self.data_width,
            elements=elements_of(self.program),
            read_latency=self.geometry.latency,
            repair_enable=self.repair,
        )

    def desc(self):
        start = None if self.program == BUILTIN else program_starts()[self.program]
        return self.march_test().desc(self.group, start, retry=int(self.retry), watchdog=64)

    def outcome(self, store=None, program=None):
        """Model outcome of the case, or of its faulty macro alone under another program."""
        if program is not None:
            other = Case(**{**self.__dict__, "program": program, "first_macro": self.macro, "last_macro": self.macro})
            return other.outcome(store)
        test = march.MarchTest.from_desc(self.desc(), microcode_store() if store is None else store)
        memories = {}
        for number in range(self.first_macro, self.last_macro + 1):
            memories[number] = march.Macro(
                self.geometry.address_bits,
                column_bits=self.geometry.column_bits,
                seed=self.geometry.seed * 31 + number,
            )
        memories[self.macro].inject(self.fault)
        result = march.mbist_test(memories, test, retry=self.retry)
        result["memories"] = memories
        return result

    def cells(self):
        fault = self.fault
        if fault.kind in (march.DECODER_OTHER, march.DECODER_BOTH):
            return f"{fault.address:#04x}->{fault.other:#04x}"
        victim = f"{fault.cell[0]:#04x}.{fault.cell[1]}"
        if fault.aggressor is None:
            return victim
        return f"{fault.aggressor[0]:#04x}.{fault.aggressor[1]}->{victim}"


def neighbour_pair(rng, geometry, width, adjacency):
    """Two adjacent cells, lower one first."""
    words = geometry.words
    columns = 1 << geometry.column_bits
    if adjacency == "bit":
        address = rng.randrange(words)
        bit = rng.randrange(width - 1)
        return (address, bit), (address, bit + 1)
    bit = rng.randrange(width)
    if adjacency == "column":
        row = rng.randrange(words // columns)
        address = row * columns + rng.randrange(columns - 1)
        return (address, bit), (address + 1, bit)
    address = rng.randrange(words - columns)
    return (address, bit), (address + columns, bit)


def distant_pair(rng, geometry, width):
    words = geometry.words
    low = rng.randrange(words // 4)
    high = rng.randrange(words // 2 + low, words)
    return (low, rng.randrange(width)), (high, rng.randrange(width))


def place(rng, variant, geometry, width):
    if variant.family in ("SAF", "TF"):
        cell = (rng.randrange(geometry.words), rng.randrange(width))
        if variant.family == "SAF":
            return march.stuck_at(*cell, variant.value)
        return march.transition(*cell, rising=variant.trigger == "up")

    if variant.distance == "near":
        choices = [] if variant.family == "AF" else ["bit"]
        if geometry.column_bits > 0:
            choices.append("column")
        if geometry.column_bits < geometry.address_bits:
            choices.append("row")
        low, high = neighbour_pair(rng, geometry, width, rng.choice(choices))
    else:
        low, high = distant_pair(rng, geometry, width)
    first, second = (low, high) if variant.direction == "below" else (high, low)

    if variant.family == "AF":
        make = march.decoder_other if variant.trigger == "other" else march.decoder_both
        return make(first[0], second[0])
    if variant.family == "CFin":
        return march.coupling_inversion(first, second, rising=variant.trigger == "up")
    return march.coupling_idempotent(first, second, rising=variant.trigger == "up", value=variant.value)


def balanced(rng, values, count):
    """count values that use every one of values about equally often, in random order."""
    result = [values[i % len(values)] for i in range(count)]
    rng.shuffle(result)
    return result


def group_geometry(boot, group):
    address_bits = 4 + (group + 2 * boot) % 3
    column_bits = (group // 2 + boot) % 5
    latency = 1 + (group + boot) % 3
    return Geometry(address_bits, column_bits, latency, seed=1000 + 16 * boot + group)


def assign_groups(boot, numbers, cost):
    """Groups for the cases of one boot, heaviest first onto the least loaded group, and
    their entry order, which visits the groups in turn so that the engines stay busy."""
    load = [0] * rec.NUM_GROUPS
    members = [[] for _ in range(rec.NUM_GROUPS)]
    for number in sorted(numbers, key=lambda number: -cost(number, group_geometry(boot, 0))):
        open_groups = [group for group in range(rec.NUM_GROUPS) if len(members[group]) < BLOCKS]
        group = min(open_groups, key=lambda group: load[group] + cost(number, group_geometry(boot, group)))
        load[group] += cost(number, group_geometry(boot, group))
        members[group].append(number)
    order = []
    for block in range(BLOCKS):
        for group in range(rec.NUM_GROUPS):
            if block < len(members[group]):
                order.append((members[group][block], group, block))
    return order


def draw_cases(seed=CASE_SEED):
    """Every fault variant under every program, with addressing, background, data width,
    retry, repair, macro range and placement drawn from the seed, spread over boots of at
    most 60 entries."""
    rng = random.Random(seed)
    pairs = [(variant, program) for variant in variants() for program in PROGRAMS]
    rng.shuffle(pairs)
    count = len(pairs)
    fast_rows = balanced(rng, [False, True], count)
    backgrounds = balanced(rng, list(range(4)), count)
    retries = balanced(rng, [False, False, False, True], count)
    repairs = balanced(rng, [False, False, False, True], count)
    # the fault stays below a narrower data width, so that its class is unchanged
    widths = [rec.MEM_DATA_WIDTH if rng.random() < 0.5 else rng.randrange(8, rec.MEM_DATA_WIDTH) for _ in range(count)]
    # fault-free neighbours of the faulty macro in the tested range
    spans = [(rng.choice((0, 0, 1)), rng.choice((0, 0, 1))) for _ in range(count)]
    boots = -(-count // MAX_CASES_PER_BOOT)
    per_boot = -(-count // boots)

    def cost(number, geometry):
        operations = march.operations(elements_of(pairs[number][1]))
        runs = 2 if retries[number] or repairs[number] else 1
        return operations * geometry.words * (1 + sum(spans[number])) * runs

    cases = []
    for boot in range(boots):
        numbers = range(boot * per_boot, min(count, (boot + 1) * per_boot))
        for entry, (number, group, block) in enumerate(assign_groups(boot, numbers, cost)):
            variant, program = pairs[number]
            geometry = group_geometry(boot, group)

            # each entry of a group owns a block of three SRAMs, fault-free but for one
            low = BLOCK_MACROS * block
            macro = low + rng.randrange(BLOCK_MACROS)
            first = max(low, macro - spans[number][0])
            last = min(low + BLOCK_MACROS - 1, macro + spans[number][1])
            case = Case(
                number, variant, program, fast_rows[number], backgrounds[number], widths[number], retries[number],
                repairs[number], boot, entry, group, macro, first, last, geometry,
            )
            case.fault = place(rng, variant, geometry, widths[number])
            cases.append(case)
    return sorted(cases, key=lambda case: case.number)


def coverage(cases):
    """Count of cases for every value of every drawn dimension."""
    return {
        "class": Counter(case.variant.name for case in cases),
        "direction": Counter(case.variant.direction for case in cases),
        "distance": Counter(case.variant.distance for case in cases),
        "program": Counter(case.program[0] for case in cases),
        "order": Counter(case.program for case in cases),
        "addressing": Counter("fast row" if case.fast_row else "fast column" for case in cases),
        "data width": Counter("full" if case.data_width == rec.MEM_DATA_WIDTH else "narrow" for case in cases),
        "retry": Counter(case.retry for case in cases),
        "repair": Counter(case.repair for case in cases),
        "background": Counter(BACKGROUND_NAMES[case.background] for case in cases),
        "latency": Counter(case.geometry.latency for case in cases),
        "macro words": Counter(case.geometry.words for case in cases),
        "column bits": Counter(case.geometry.column_bits for case in cases),
        "macros": Counter(case.last_macro - case.first_macro + 1 for case in cases),
    }


def describe_outcome(status, runs, detail):
    fields = rec.MBIST_DETAIL.unpack(detail)
    words = [f"{rec.STATUS_NAMES[status]}/{runs}"]
    if fields["fail_bits"]:
        words.append(f"m{fields['macro']} a{fields['address']:#04x} b{fields['low_bit']} n{fields['fail_bits']}")
    if fields["repair"] or fields["cam_overflow"]:
        words.append(f"r{fields['repair']}" + ("o" if fields["cam_overflow"] else ""))
    return " ".join(words)


def table(cases, outcomes, records=None):
    """Lines of the case table; records, when given, adds the RTL's result."""
    head = (
        f"{'case':>4} {'ent':>3} {'grp':>3} {'range':<5} {'mac':>3} {'lat':>3} {'words':>6} {'width':>5} {'retry':<5} {'rep':<3} "
        f"{'program':<8} {'order':<5} {'addressing':<11} {'background':<13} {'class':<11} {'dir':<5} "
        f"{'dist':<4} {'cells':<18} {'model':<32}"
    )
    lines = [head + (" rtl" if records is not None else "")]
    for case in cases:
        outcome = outcomes[case.number]
        geometry = case.geometry
        line = (
            f"{case.number:>4} {case.entry:>3} {case.group:>3} {case.first_macro:>2}-{case.last_macro:<2} "
            f"{case.macro:>3} {geometry.latency:>3} {geometry.words:>3}/{1 << geometry.column_bits:<2} "
            f"{case.data_width:>5} {'yes' if case.retry else 'no':<5} {'yes' if case.repair else 'no':<3} "
            f"{case.program[0]:<8} {case.program[1]:<5} {'fast row' if case.fast_row else 'fast column':<11} "
            f"{BACKGROUND_NAMES[case.background]:<13} {case.variant.name:<11} {case.variant.direction:<5} "
            f"{case.variant.distance:<4} {case.cells():<18} "
            f"{describe_outcome(outcome['status'], outcome['runs'], outcome['detail']):<32}"
        )
        if records is not None:
            record = records.get(case.entry)
            line += " " + (describe_outcome(record.status, record.runs, record.detail) if record else "no record")
        lines.append(line)
    return lines


class CaseEntry:
    """Schedule entry of one case, tested on its own block of macros."""

    kind = rec.KIND_MBIST
    offline = True

    def __init__(self, case, group_faults):
        self.case = case
        self.group_faults = group_faults
        self.target = case.group

    def desc(self):
        return self.case.desc()

    def records(self, scenario):
        return []

    def configure(self, bench):
        geometry = self.case.geometry
        bench.memory.configure(
            self.case.group,
            geometry.address_bits,
            geometry.column_bits,
            geometry.latency,
            self.group_faults,
            geometry.seed,
        )

    def expect(self, entry, scenario, build):
        outcome = scenario.outcomes[self.case.number]
        return rec.ResultRecord(
            entry, rec.KIND_MBIST, self.case.group, outcome["status"], outcome["runs"], outcome["cause"], 0,
            outcome["detail"],
        )


class FaultScenario(Scenario):
    """One boot image: the programs loaded once, then one entry per case in entry order."""

    def __init__(self, cases, build=rec.DEFAULT_BUILD):
        super().__init__(build)
        self.store = microcode_store()
        self.outcomes = {case.number: case.outcome(self.store) for case in cases}
        faults = {}
        for case in cases:
            faults.setdefault(case.group, {})[case.macro] = [case.fault]
        for case in sorted(cases, key=lambda case: case.entry):
            assert self.add(CaseEntry(case, faults[case.group])) == case.entry

    def table_records(self):
        words = [self.store[address] for address in sorted(self.store)]
        return image.microcode_records(STORE_BASE, words) + super().table_records()


def boots():
    return sorted({case.boot for case in draw_cases()})


def covering_fuse_word(case):
    """A fuse word whose spares would hide the case's fault, if a build took it."""
    fault = case.fault
    address, bit = (fault.address, 0) if fault.cell is None else fault.cell
    row = address >> case.geometry.column_bits
    return image.fuse_word(case.group * rec.GROUP_MACROS + case.macro, rows=[row], columns=[bit])


def reduced_cases():
    """The cases of one boot as the reduced build runs them, with repair cleared in the record
    because a march test with repair enabled fails the range check there."""
    return [replace(case, repair=False) for case in draw_cases() if case.boot == REDUCED_BOOT]


async def run_boot(dut, cases, build, seed, label, fuse_words=()):
    started = time.monotonic()
    bench = Bench(dut, seed=seed, build=build)
    bench.unmeasured_counter_clocks()
    scenario = FaultScenario(cases, build)
    scenario.fuse_words = list(fuse_words)
    await offline.start(bench, scenario)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 300_000)
    expected = scenario.expected(bench)
    records, problems = await offline.finish_session(bench, scenario, expected)

    # every operation of every program reaches the macros
    outcomes = scenario.outcomes
    for group in range(rec.NUM_GROUPS):
        operations = sum(
            run.run.operations for case in cases if case.group == group for run in outcomes[case.number]["run_results"]
        )
        seen = bench.memory.reads[group] + bench.memory.writes[group]
        if seen != operations:
            problems.append(f"group {group}: {seen} memory accesses, the programs have {operations} operations")

    # the written data shows in the final contents, bits above the data width included, and
    # new repairs reach the collars
    for case in cases:
        for number, memory in outcomes[case.number]["memories"].items():
            seen = bench.memory.macros[case.group][number]
            if seen is None:
                problems.append(f"case {case.number}: group {case.group} macro {number} never accessed")
                continue
            active = bench.memory.active[case.group][number]
            if (active.rows, active.columns) != (memory.repair.rows, memory.repair.columns):
                problems.append(
                    f"case {case.number}: group {case.group} macro {number} collar holds {active}, "
                    f"model {memory.repair}"
                )
            differ = [address for address in range(memory.words) if seen.main[address] != memory.main[address]]
            if differ:
                address = differ[0]
                problems.append(
                    f"case {case.number}: group {case.group} macro {number} holds {seen.main[address]:#x} at "
                    f"{address:#x}, model {memory.main[address]:#x} ({len(differ)} words differ)"
                )

    if not build.repair_en and bench.fuses.accepted:
        problems.append(f"{len(bench.fuses.accepted)} fuse words taken by a build without repair")

    # FUSE_CTRL stays at its reset value, so no repair goes to the fuses
    if bench.fuses.programs:
        problems.append(f"fuse program requests {[hex(data) for _, data in bench.fuses.programs]} with programming off")

    by_entry = {record.entry: record for record in records}
    for line in table(cases, outcomes, by_entry):
        log.info("%s", line)
    missed = sum(outcome["status"] == rec.STATUS_PASS for outcome in outcomes.values())
    repaired = sum(
        bool(word.used_rows() or word.used_columns()) for words in bench.memory.active for word in words
    )
    log.info(
        "%s: %d cases, %d escapes in the model, %d collars repaired, %d cycles, %.0f s",
        label, len(cases), missed, repaired, bench.cycle, time.monotonic() - started,
    )
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(boot=boots())
async def memory_faults(dut, boot):
    every_case = draw_cases()
    if boot == 0:
        for dimension, counts in coverage(every_case).items():
            values = sorted(counts.items(), key=str)
            log.info("%s: %s", dimension, ", ".join(f"{value} {count}" for value, count in values))
    cases = [case for case in every_case if case.boot == boot]
    await run_boot(dut, cases, rec.DEFAULT_BUILD, 70 + boot, f"boot {boot}")


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def reduced_memory_faults(dut):
    """The cases of one boot on the reduced build, which has no repair logic: detection and
    the record detail match the model with repair not built. The fuse controller offers a word
    that would hide each fault, and the build must not take it."""
    cases = reduced_cases()
    words = [covering_fuse_word(case) for case in cases]
    await run_boot(dut, cases, rec.REDUCED_BUILD, 80 + REDUCED_BOOT, f"reduced build, boot {REDUCED_BOOT}", words)
