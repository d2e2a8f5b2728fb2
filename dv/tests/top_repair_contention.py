import logging
import random
import time
from dataclasses import dataclass

import cocotb

from env import offline
from env.bench import Bench
from env.ports import reader
from env.scan import bits
from env.scenario import MbistEntry, Scenario
from model import bira, march
from model import records as rec
from top_fuse import boot_chain_problems, collar_problems, macro_id, model, program_problems

CYCLE_NS = 2.5
CASE_SEED = 8123
DRAW_LIMIT = 200
WRITE_ALLOWANCE = 16
# longest wait for the shared repair RAM port while every other requester is active
RAM_WAIT = 24
CAM_HOLD = 9
LOAD_HOLD = 5
PROGRAM_DELAY = (0, 30)
log = logging.getLogger("cocotb.top")


@dataclass(frozen=True)
class Shape:
    macros: int
    address_bits: int
    column_bits: int

    @property
    def words(self):
        return 1 << self.address_bits

    @property
    def rows(self):
        return self.words >> self.column_bits


# Entries 0 and 8 are short, so their chain shifts and program requests fall among the failing
# reads of the seven engines that run the long entries 1 to 7. Entries 8, 9 and 10 take engine 0
# in turn while those still fail, and the rest follow on engines 1 to 7 while the program
# requests of entries 1 to 7 are sent.
# The ranges keep to the SRAM positions, which lead every group, because only SRAMs take repairs.
SRAM_MACROS = rec.DEFAULT_GROUP_CLASSES.count(rec.MACRO_SRAM)
assert set(rec.DEFAULT_GROUP_CLASSES[:SRAM_MACROS]) == {rec.MACRO_SRAM}
SHAPES = (
    (Shape(SRAM_MACROS, 3, 1),)
    + (Shape(SRAM_MACROS, 6, 2),) * 7
    + (Shape(SRAM_MACROS, 3, 1),)
    + (Shape(6, 4, 1),) * 7
)


def same_parity_pair(rng, avoid=()):
    """Two data bits of one parity, so that a stuck-at-0 column on one and a stuck-at-1 column on
    the other make every read fail under each background."""
    first = rng.choice([bit for bit in range(rec.MEM_DATA_WIDTH) if bit not in avoid])
    second = rng.choice([bit for bit in range(first % 2, rec.MEM_DATA_WIDTH, 2) if bit != first and bit not in avoid])
    return first, second


def draw_macro(rng, group, number, shape):
    """The fuse word (or None) and the faults of one macro: two stuck columns that fail every
    read, beside a few cells, a bit pair or a wide row for the allocator."""
    existing = rec.Repair.empty(macro_id(group, number))
    if rng.random() < 0.4:
        existing.rows[rng.randrange(rec.SPARE_ROWS)] = rng.randrange(shape.rows)
    fuse_column = None
    if rng.random() < 0.5:
        fuse_column = rng.randrange(rec.MEM_DATA_WIDTH)
        existing.columns[rng.randrange(rec.SPARE_COLUMNS)] = fuse_column
    word = existing.pack() if existing.used_rows() or existing.used_columns() else None

    low, high = same_parity_pair(rng, avoid=(fuse_column,))
    faults = [march.stuck_at(address, low, 0) for address in range(shape.words)]
    faults += [march.stuck_at(address, high, 1) for address in range(shape.words)]
    others = [bit for bit in range(rec.MEM_DATA_WIDTH) if bit not in (low, high, fuse_column)]
    pattern = rng.choice(("none", "cells", "pair", "row"))
    if pattern == "cells":
        for _ in range(rng.randint(1, 3)):
            faults.append(march.stuck_at(rng.randrange(shape.words), rng.choice(others), rng.randrange(2)))
    elif pattern == "pair":
        bit = rng.choice(others)
        for row in rng.sample(range(shape.rows), 2):
            address = row << shape.column_bits | rng.randrange(1 << shape.column_bits)
            faults.append(march.stuck_at(address, bit, rng.randrange(2)))
    elif pattern == "row":
        address = rng.randrange(shape.words)
        value = rng.randrange(2)
        faults += [march.stuck_at(address, bit, value) for bit in rng.sample(others, rng.randint(2, 4))]
    return word, faults, pattern


def entry_for(group, shape, latency, background, faults, first_macro=0, last_macro=None, **options):
    options.setdefault("watchdog", 64)
    return MbistEntry(
        group,
        first_macro=first_macro,
        last_macro=shape.macros - 1 if last_macro is None else last_macro,
        address_bits=shape.address_bits,
        column_bits=shape.column_bits,
        background=background,
        latency=latency,
        repair=True,
        faults=faults,
        **options,
    )


def fitting_draw(draw, single_entry, fits, failure):
    """Draw a macro's fuse word, faults and fail pattern again until the model, running the
    macro alone with fuse programming on, gives an outcome that fits."""
    for _ in range(DRAW_LIMIT):
        word, macro_faults, pattern = draw()
        alone = Scenario()
        alone.fuse_program = True
        alone.fuse_words = [word] if word is not None else []
        if fits(model(single_entry(macro_faults), alone)):
            return word, macro_faults, pattern
    raise AssertionError(f"{failure} in {DRAW_LIMIT}")


def contention_scenario(seed=CASE_SEED):
    """One entry per group, every macro of every entry with faults that its first run repairs
    and its verifying run passes, and fuse programming on. Returns the scenario and the fault
    pattern of each macro."""
    rng = random.Random(seed)
    scenario = Scenario()
    scenario.fuse_program = True
    patterns = {}
    words = []
    for group, shape in enumerate(SHAPES):
        latency = rng.randint(1, 3)
        background = rng.randrange(4)
        faults = {}
        for number in range(shape.macros):
            word, macro_faults, pattern = fitting_draw(
                lambda: draw_macro(rng, group, number, shape),
                lambda macro_faults: entry_for(group, shape, latency, background, {number: macro_faults}, number,
                                               number),
                lambda outcome: outcome["status"] == rec.STATUS_RETRIED and len(outcome["fuse_programs"]) == 1,
                f"group {group} macro {number}: no repairable draw")
            faults[number] = macro_faults
            patterns[(group, number)] = pattern
            if word is not None:
                words.append(word)
        scenario.add(entry_for(group, shape, latency, background, faults))
    rng.shuffle(words)
    scenario.fuse_words = words
    return scenario, patterns


def run_budgets(entry, outcome, repairs):
    """Target of each run from its first access to its last read data: the operation cycles of
    the program and 32 per macro (10N + 32 for March C-), 16 more per CAM write, and the longest repair RAM wait for each macro with a failing read.
    Also returns the CAM writes and RAM reads of each run."""
    budgets = []
    existing = {number: repairs.get(macro_id(entry.group, number), rec.Repair.empty()) for number in
                range(entry.first_macro, entry.last_macro + 1)}
    for result in outcome["run_results"]:
        writes = loads = 0
        for number in existing:
            reads = result.run.failures_of(number)
            if reads:
                writes += len(bira.cam_writes(existing[number], reads, entry.column_bits))
                loads += 1
        macros = entry.last_macro - entry.first_macro + 1
        budget = macros * march.cycle_bound(entry.march_test(), rec.MACRO_SRAM) + WRITE_ALLOWANCE * writes
        budgets.append((budget + RAM_WAIT * loads, writes, loads))
        for number, repair in result.repairs.items():
            existing[number] = repair
    return budgets


class PortLog:
    """Memory accesses, failing reads, chain shifts and program request levels seen at the ports,
    cycle by cycle. Each group's access is matched with the next operation of its March C-, so a
    failing read is one whose data differs from the operation's expected data."""

    def __init__(self, bench, scenario):
        self.bench = bench
        self.memory = bench.memory
        self.entries = {entry.group: entry for entry in scenario.entries}
        self.operations = {group: list(march.march_operations(entry.march_test()))
                           for group, entry in self.entries.items()}
        self.count = {group: 0 for group in self.entries}
        self.accesses = {group: [] for group in self.entries}
        self.failures = {group: [] for group in self.entries}
        self.order_errors = []
        self.failing = {}
        self.shifting = {}
        self.program_up = set()
        self.program_valid = reader(bench.dut.o_fuse_prog_valid)
        self.memory_sample = self.memory.sample
        self.memory.sample = self.sample

    def sample(self, s):
        if s.mem_en:
            self._access(s)
        if s.rep_shift:
            self.shifting[s.cycle] = s.rep_shift
        if self.program_valid():
            self.program_up.add(s.cycle)
        self.memory_sample(s)

    def _access(self, s):
        memory = self.memory
        write = memory.write_port()
        select = memory.select_port()
        address = memory.address_port()
        for group in bits(s.mem_en):
            if group not in self.entries:
                continue
            number = (select >> (4 * group)) & 0xF
            word_address = (address >> (rec.MEM_ADDR_WIDTH * group)) & ((1 << rec.MEM_ADDR_WIDTH) - 1)
            is_write = bool(write >> group & 1)
            operations = self.operations[group]
            index = self.count[group]
            self.count[group] += 1
            self.accesses[group].append(s.cycle)
            if index >= 2 * len(operations):
                continue
            run = index // len(operations)
            want_number, want_read, want_address, data = operations[index % len(operations)]
            if (number, not is_write, word_address) != (want_number, want_read, want_address):
                if len(self.order_errors) < 5:
                    self.order_errors.append(
                        f"group {group} access {index}: {'write' if is_write else 'read'} of macro {number} "
                        f"at {word_address:#x}, March C- has {'read' if want_read else 'write'} of macro "
                        f"{want_number} at {want_address:#x}")
                continue
            if is_write or word_address >= (1 << self.entries[group].address_bits):
                continue
            seen = memory.macro(group, number).read(word_address) & ((1 << self.entries[group].data_width) - 1)
            if seen != data:
                self.failures[group].append((run, s.cycle, number, word_address, seen ^ data))
                self.failing.setdefault(s.cycle, set()).add(group)


def span(cycles, latency):
    return cycles[-1] + latency + 1 - cycles[0]


def overlap_figures(port_log, window=1):
    """Cycles in which every engine has a failing read, in which a chain shifts while the other
    seven engines have failing reads, and the first of these with a program request up. A group
    counts from its failing read for window cycles."""
    engines = rec.NUM_ENGINES
    active = {}
    for cycle, groups in port_log.failing.items():
        for offset in range(window):
            active.setdefault(cycle + offset, set()).update(groups)
    all_failing = sorted(cycle for cycle, groups in active.items() if len(groups) == engines)
    beside_shift = sorted(
        cycle for cycle, shifting in port_log.shifting.items()
        if len(active.get(cycle, set()) - set(bits(shifting))) >= engines - 1
    )
    with_program = [cycle for cycle in all_failing if cycle in port_log.program_up]
    return all_failing, beside_shift, with_program


def sequence_problems(port_log, outcomes, scenario):
    problems = list(port_log.order_errors)
    for index, entry in enumerate(scenario.entries):
        group = entry.group
        outcome = outcomes[index]
        operations = len(port_log.operations[group])
        wanted = operations * outcome["runs"]
        if port_log.count[group] != wanted:
            problems.append(f"group {group}: {port_log.count[group]} accesses, {outcome['runs']} runs of March C- have "
                            f"{wanted}")
        for run, result in enumerate(outcome["run_results"]):
            want = [(read.macro, read.address, read.bits) for read in result.run.failures]
            seen = [(number, address, failing) for number_run, _, number, address, failing in port_log.failures[group]
                    if number_run == run]
            if seen != want:
                first = next((i for i, pair in enumerate(zip(seen, want)) if pair[0] != pair[1]), min(len(seen), len(want)))
                problems.append(f"group {group} run {run + 1}: {len(seen)} failing reads at the ports, model "
                                f"{len(want)}, first difference at read {first}")
    return problems


def budget_problems(port_log, outcomes, scenario, repairs):
    problems = []
    for index, entry in enumerate(scenario.entries):
        group = entry.group
        operations = len(port_log.operations[group])
        accesses = port_log.accesses[group]
        budgets = run_budgets(entry, outcomes[index], repairs)
        for run, (budget, writes, loads) in enumerate(budgets):
            cycles = accesses[run * operations:(run + 1) * operations]
            if len(cycles) != operations:
                continue
            taken = span(cycles, entry.latency)
            macros = entry.last_macro - entry.first_macro + 1
            log.info("group %2d run %d from cycle %5d: %2d macros of %2d words, %4d cycles from the first access to "
                     "the last read data, target %4d (%3d CAM writes, %2d repair RAM reads)",
                     group, run + 1, cycles[0], macros, 1 << entry.address_bits, taken, budget, writes, loads)
            if taken > budget:
                problems.append(f"group {group} run {run + 1}: {taken} cycles, target {budget} ({writes} CAM writes, "
                                f"{loads} repair RAM reads)")
    return problems


async def contention_session(dut, scenario, seed, program_delay, idle_limit):
    """Boot with soft repair from fuses, run the session and wait for its program requests;
    returns the bench, the port log, the model's outcomes and fuse load, and the problems
    found in the records, repair words and program requests."""
    outcomes = {index: model(entry, scenario) for index, entry in enumerate(scenario.entries)}
    fuses = bira.load_fuses(scenario.fuse_words)
    bench = Bench(dut, seed=seed)
    bench.unmeasured_counter_clocks()
    bench.fuses.program_delay = program_delay
    port_log = PortLog(bench, scenario)
    problems = []

    # soft repair at boot
    await offline.start(bench, scenario, fuse_program=True)
    await offline.wait_boot(bench, 20_000)
    await bench.until(lambda: all(chain is not None for chain in bench.memory.boot_chain), 8_000, "repair chains")
    fuse_status = rec.FUSE_STATUS_LAYOUT.unpack(await bench.apb.read(rec.REG_FUSE_STATUS))
    if fuse_status != {"done": 1, "corrupt": 0}:
        problems.append(f"FUSE_STATUS {fuse_status}, every fuse word is good")
    if bench.fuses.accepted != scenario.fuse_words:
        problems.append("fuse words not all taken in order")
    problems += boot_chain_problems(bench, fuses)

    # session, records and program requests
    await offline.wait_idle(bench, idle_limit)
    _, session_problems = await offline.finish_session(bench, scenario, scenario.expected(bench))
    problems += session_problems
    wanted = sum(len(outcome["fuse_programs"]) for outcome in outcomes.values())
    for _ in range(40):
        if len(bench.fuses.programs) >= wanted:
            break
        await bench.cycles(200)
    await bench.cycles(200)
    problems += program_problems(bench.fuses.programs, scenario, outcomes, bench.memory.macro_access)
    problems += collar_problems(bench, scenario, outcomes)
    return bench, port_log, outcomes, fuses, problems


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def repair_ram_contention(dut):
    """Every engine takes failing reads in the same cycles, while chains shift and program
    requests of earlier tests are read from the repair RAM."""
    started = time.monotonic()
    scenario, _ = contention_scenario()
    bench, port_log, outcomes, fuses, problems = await contention_session(dut, scenario, 81, PROGRAM_DELAY, 300_000)

    # accesses, failing reads and run lengths at the ports
    problems += sequence_problems(port_log, outcomes, scenario)
    problems += budget_problems(port_log, outcomes, scenario, fuses.repairs)

    # The overlaps that the case is built for. March C- alternates reads and writes, so an engine
    # that fails every read shows a failing read every second cycle, and the checks count a group
    # for two cycles from each of its failing reads.
    for window in (1, 2):
        all_failing, beside_shift, with_program = overlap_figures(port_log, window)
        taken = [cycle for cycle, _ in bench.fuses.programs]
        during = [cycle for cycle in taken if any(abs(cycle - other) <= RAM_WAIT for other in all_failing)]
        log.info("within %d cycles: %d cycles with failing reads on all %d engines, %d with a chain shifting beside "
                 "seven engines with failing reads, %d with all eight and a program request up, %d program requests "
                 "taken within %d cycles of one with all eight", window, len(all_failing), rec.NUM_ENGINES,
                 len(beside_shift), len(with_program), len(during), RAM_WAIT)
    if not all_failing:
        problems.append("no cycle with failing reads on every engine")
    if not beside_shift:
        problems.append("no chain shift beside failing reads on the other seven engines")
    if not with_program or not during:
        problems.append("no program request sent while every engine has failing reads")
    log.info("%d fail words, %d program requests, %d cycles, %.0f s", sum(len(reads) for reads in port_log.failures.values()),
             len(bench.fuses.programs), bench.cycle, time.monotonic() - started)
    offline.conclude(bench, problems)
    bench.check()


# Reads dominate the stored program, so the engines take failing reads in nearly every cycle
# of their first runs, and their read cycles line up whatever the dispatch order.
READ_PRESSURE = (
    march.element("up", "w0"),
    march.element("up", *["r0"] * 8),
    march.element("down", *["r0"] * 8),
    march.element("up", *["r0"] * 8),
)
PRESSURE_SEED = 4425
PRESSURE_WATCHDOG = 12
PRESSURE_COLUMN_BITS = 2
# The fuse controller takes each program request late, so that one is still up when the next
# test on the engine reaches its failing reads.
PRESSURE_PROGRAM_DELAY = (100, 200)
# Group, address bits, fault kinds of the macros from 0 up, and whether the record asks for a
# retry. Entry 0 is short, so its chain shift, verifying run and program request fall among the
# failing reads of entries 1 to 7 in their first macro, and entry 8 then takes engine 0 while
# those still fail.
PRESSURE_PLAN = (
    (0, 6, ("repair",), False),
    (1, 7, ("repair",) * 3, True),
    (2, 7, ("repair", "overflow", "repair"), False),
    (3, 7, ("repair", "rows", "repair"), True),
    (4, 7, ("overflow", "columns", "rows"), False),
    (5, 7, ("columns", "overflow", "rows"), True),
    (6, 7, ("columns", "repair", "repair"), False),
    (7, 7, ("repair",) * 3, False),
    (8, 6, ("repair", "overflow", "repair"), False),
)
CHAIN_BITS = rec.GROUP_MACROS * rec.REPAIR_W


def beyond_limits(rng, shape, background, kind, avoid):
    """Faults that the repair analysis cannot cover: nine lone cells that overflow the CAM, three
    rows of four more failing bits, or three more stuck columns. A cell is stuck at the inverse
    of the background, so that every read of it fails."""
    others = [bit for bit in range(rec.MEM_DATA_WIDTH) if bit not in avoid]

    def failing(address, bit):
        expected = march.background_word(address, shape.column_bits, background, rec.MEM_DATA_WIDTH) >> bit & 1
        return march.stuck_at(address, bit, expected ^ 1)

    def somewhere(row):
        return row << shape.column_bits | rng.randrange(1 << shape.column_bits)

    if kind == "overflow":
        rows = rng.sample(range(3, shape.rows), rec.CAM_ENTRIES + 1)
        return [failing(somewhere(row), bit) for row, bit in zip(rows, rng.sample(others, len(rows)))]
    if kind == "rows":
        addresses = [somewhere(row) for row in rng.sample(range(shape.rows), rec.SPARE_ROWS + 1)]
        return [failing(address, bit) for address in addresses for bit in rng.sample(others, 4)]
    faults = []
    for bit in rng.sample(others, 3):
        value = rng.randrange(2)
        faults += [march.stuck_at(address, bit, value) for address in range(shape.words)]
    return faults


def pressure_macro(rng, group, number, shape, background, kind):
    """The fuse word (or None) and faults of one macro. Every macro has the two stuck columns
    that fail every read, and the other faults of its kind."""
    word, faults, pattern = draw_macro(rng, group, number, shape)
    if kind != "repair":
        low, high = faults[0].cell[1], faults[shape.words].cell[1]
        faults = faults[:2 * shape.words] + beyond_limits(rng, shape, background, kind, (low, high))
        pattern = kind
    return word, faults, pattern


def macro_fits(kind, outcome, number):
    if kind == "repair":
        return outcome["status"] == rec.STATUS_RETRIED and len(outcome["fuse_programs"]) == 1
    analysis = outcome["run_results"][0].outcomes.get(number)
    return (analysis is not None and analysis.outcome == rec.REPAIR_UNREPAIRABLE
            and analysis.overflow == (kind == "overflow"))


def pressure_entry(group, shape, latency, background, retry, faults, first_macro=0, last_macro=None):
    return entry_for(group, shape, latency, background, faults, first_macro, last_macro, retry=retry, builtin=False,
                     elements=READ_PRESSURE, program_start=0, watchdog=PRESSURE_WATCHDOG)


def pressure_scenario(seed=PRESSURE_SEED):
    """Entries on groups 0 to 8, all running the read-pressure program, with fuse programming on.
    Each macro is drawn again until the model, running it alone, gives the outcome of its kind."""
    rng = random.Random(seed)
    scenario = Scenario()
    scenario.fuse_program = True
    patterns = {}
    words = []
    for group, address_bits, kinds, retry in PRESSURE_PLAN:
        shape = Shape(len(kinds), address_bits, PRESSURE_COLUMN_BITS)
        latency = rng.randint(1, 3)
        background = rng.randrange(4)
        faults = {}
        for number, kind in enumerate(kinds):
            word, macro_faults, pattern = fitting_draw(
                lambda: pressure_macro(rng, group, number, shape, background, kind),
                lambda macro_faults: pressure_entry(group, shape, latency, background, retry, {number: macro_faults},
                                                    number, number),
                lambda outcome: macro_fits(kind, outcome, number),
                f"group {group} macro {number}: no {kind} draw")
            faults[number] = macro_faults
            patterns[(group, number)] = pattern
            if word is not None:
                words.append(word)
        scenario.add(pressure_entry(group, shape, latency, background, retry, faults))
    rng.shuffle(words)
    scenario.fuse_words = words
    return scenario, patterns


def run_cycles(port_log, group, run):
    operations = port_log.operations[group]
    return port_log.accesses[group][run * len(operations):(run + 1) * len(operations)], operations


def element_gaps(entry, cycles):
    """Cycles without a strobe inside the elements of a run, left out between elements."""
    gaps = []
    position = 0
    for _ in range(entry.first_macro, entry.last_macro + 1):
        for item in READ_PRESSURE:
            length = march.element_cycles(item, 1 << entry.address_bits, entry.data_width)
            part = cycles[position:position + length]
            gaps += [(position + index + 1, later - earlier - 1)
                     for index, (earlier, later) in enumerate(zip(part, part[1:])) if later > earlier + 1]
            position += length
    return gaps


def clean_run_problems(port_log, entry, outcome):
    """A run without failing reads is a run of fault-free macros: every element issues a strobe in
    every cycle, and each macro takes at most its operation cycles plus 32 from its first strobe
    to its last read data."""
    problems = []
    group = entry.group
    bound = march.cycle_bound(entry.march_test(), rec.MACRO_SRAM)
    for run, result in enumerate(outcome["run_results"]):
        cycles, operations = run_cycles(port_log, group, run)
        if result.run.failures or len(cycles) != len(operations):
            continue
        gaps = element_gaps(entry, cycles)
        if gaps:
            access, length = gaps[0]
            problems.append(f"group {group} run {run + 1}: {len(gaps)} gaps inside elements without a failing read, "
                            f"the first of {length} cycles before access {access}")
        for number in range(entry.first_macro, entry.last_macro + 1):
            own = [cycle for cycle, (macro, *_) in zip(cycles, operations) if macro == number]
            taken = span(own, entry.latency)
            if taken > bound:
                problems.append(f"group {group} run {run + 1} macro {number}: {taken} cycles without a failing read, "
                                f"bound {bound}")
    return problems


def hold_problems(port_log, entry, outcome, repairs):
    """A read that leaves the CAM as it was never stalls the engine, so the cycles without a
    strobe inside the elements of a run are at most the holds of its CAM writes: 9 cycles each,
    and 5 more and the repair RAM wait for the first failing read of each macro."""
    problems = []
    budgets = run_budgets(entry, outcome, repairs)
    for run, (budget, writes, loads) in enumerate(budgets):
        cycles, operations = run_cycles(port_log, entry.group, run)
        if len(cycles) != len(operations):
            continue
        inside = sum(length for _, length in element_gaps(entry, cycles))
        between = cycles[-1] - cycles[0] + 1 - len(cycles) - inside
        bound = CAM_HOLD * writes + (LOAD_HOLD + RAM_WAIT) * loads
        log.info("group %d run %d from cycle %5d: %4d cycles to the last read data, %4d failing reads, %3d cycles "
                 "without a strobe inside elements (hold bound %3d for %2d CAM writes and %d repair word loads) and "
                 "%3d between them, March C- form of the run target %4d", entry.group, run + 1, cycles[0],
                 span(cycles, entry.latency), len(outcome["run_results"][run].run.failures), inside, bound, writes,
                 loads, between, budget)
        if inside > bound:
            problems.append(f"group {entry.group} run {run + 1}: {inside} cycles without a strobe inside elements, "
                            f"the holds of {writes} CAM writes and {loads} repair word loads allow {bound}")
    return problems


def watchdog_problems(port_log, scenario, outcomes):
    """Each run, from its first strobe to its last read data, inside its watchdog."""
    problems = []
    for index, entry in enumerate(scenario.entries):
        limit = entry.watchdog * rec.WDOG_UNIT_CYCLES
        for run in range(outcomes[index]["runs"]):
            cycles, operations = run_cycles(port_log, entry.group, run)
            if len(cycles) == len(operations) and span(cycles, entry.latency) >= limit:
                problems.append(f"group {entry.group} run {run + 1}: {span(cycles, entry.latency)} cycles of "
                                f"strobes, watchdog {limit}")
    return problems


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def read_pressure(dut):
    """Eight engines run a program of reads over macros whose every read fails, with faults
    within and beyond what the repair analysis covers, so that all eight take failing reads in
    the same cycles through most of their first runs."""
    started = time.monotonic()
    scenario, _ = pressure_scenario()
    bench, port_log, outcomes, fuses, problems = await contention_session(dut, scenario, 83, PRESSURE_PROGRAM_DELAY,
                                                                          100_000)

    # accesses, failing reads and throughput at the ports
    problems += sequence_problems(port_log, outcomes, scenario)
    problems += watchdog_problems(port_log, scenario, outcomes)
    for index, entry in enumerate(scenario.entries):
        problems += clean_run_problems(port_log, entry, outcomes[index])
        problems += hold_problems(port_log, entry, outcomes[index], fuses.repairs)

    # The overlaps the case is built for. Every engine has failing reads only while engine 0 runs
    # the first run of entry 0 or entry 8, and half of those runs' failing reads are asked to meet
    # failing reads on all seven other engines.
    all_failing, beside_shift, with_program = overlap_figures(port_log)
    engine_zero = sum(len(outcomes[index]["run_results"][0].run.failures) for index in (0, len(PRESSURE_PLAN) - 1))
    log.info("%d cycles with failing reads on all %d engines (%d failing reads in the first runs on engine 0), %d "
             "with a chain shifting beside seven engines with failing reads, %d with all eight and a program request "
             "up", len(all_failing), rec.NUM_ENGINES, engine_zero, len(beside_shift), len(with_program))
    if len(all_failing) < engine_zero // 2:
        problems.append(f"{len(all_failing)} cycles with failing reads on every engine, at least {engine_zero // 2} "
                        f"wanted")
    if len(beside_shift) < CHAIN_BITS // 2:
        problems.append(f"{len(beside_shift)} cycles with a chain shifting beside seven engines with failing reads, "
                        f"at least half a chain load wanted")
    if not with_program:
        problems.append("no program request up while every engine has failing reads")
    fail_words = sum(len(reads) for reads in port_log.failures.values())
    log.info("%d fail words, %d program requests, %d cycles, %.0f s", fail_words, len(bench.fuses.programs),
             bench.cycle, time.monotonic() - started)
    offline.conclude(bench, problems)
    bench.check()
