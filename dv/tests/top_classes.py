import logging
import random
import time
from collections import Counter
from dataclasses import dataclass

import cocotb

from env import bootcheck, offline
from env.bench import Bench
from env.scenario import MbistEntry, Scenario
from env.strobes import StrobeLog
from model import bira, image, march, regfile, tcam
from model import records as rec
from top_memory_faults import BACKGROUND_NAMES, Geometry, Variant, balanced, place

CYCLE_NS = 2.5
CASE_SEED = 3030
BOOTS = 4
WHOLE_RANGE = (11, 15)
MAX_ENTRIES = 60
log = logging.getLogger("cocotb.top")

SRAM = rec.MACRO_SRAM
REGFILE = rec.MACRO_REGFILE
TCAM = rec.MACRO_TCAM
CLASS_NAMES = {SRAM: "SRAM", REGFILE: "register file", TCAM: "TCAM"}
POSITIONS = {
    macro_class: tuple(number for number, kind in enumerate(rec.DEFAULT_GROUP_CLASSES) if kind == macro_class)
    for macro_class in CLASS_NAMES
}

# stored programs
TWO_PORT_PAIR = (march.two_port("up", "r0", "w1"), march.two_port("down", "r1", "w0"))
PROGRAMS = {
    "March X": march.MARCH_X,
    "MATS+ down": march.mirror(march.MATS_PLUS),
    "March C- down": march.mirror(march.MARCH_C_MINUS),
    "March X two-port": tuple(march.MARCH_X) + TWO_PORT_PAIR,
    "two-port": (march.element("up", "w0"),) + TWO_PORT_PAIR + (march.element("up", "r0"),),
    "TCAM searches": march.TCAM_PROGRAM[12:],
    "TCAM planes": (
        march.tcam("up", "wd0"),
        march.tcam("up", "rd0", "wd1"),
        march.tcam("down", "rd1", "wd0"),
        march.tcam("up", "wm0"),
        march.tcam("up", "rm0", "wm1"),
        march.tcam("down", "rm1", "wm0"),
        march.tcam("up", "wd0", "wm0", solid=True),
        march.tcam("up", "s0-below", "wd1", solid=True),
        march.bit_walk("down", "s1-miss"),
    ),
}
BUILTIN = "built-in"
CLASS_PROGRAMS = {
    SRAM: (BUILTIN, "March X", "MATS+ down", "March C- down"),
    REGFILE: (BUILTIN, "March X", "March X two-port", "two-port"),
    TCAM: (BUILTIN, "March X", "TCAM searches", "TCAM planes"),
}
# two stores of at most 32 instructions, boots alternating between them
STORES = (
    ("March X", "MATS+ down", "March X two-port", "TCAM searches", "TCAM planes"),
    ("March X", "March C- down", "two-port", "March X two-port", "TCAM searches"),
)


def store_layout(store):
    """Program starts and microcode words of a store, the programs packed from address 0."""
    starts = {}
    words = []
    for name in STORES[store]:
        starts[name] = len(words)
        words += march.encode_program(PROGRAMS[name])
    assert len(words) <= rec.UCODE_DEPTH, f"store {store} holds {len(words)} instructions"
    return starts, words


def boot_store(boot):
    return boot % len(STORES)


def program_elements(program):
    return None if program == BUILTIN else PROGRAMS[program]


def runs_on(program, macro_class):
    """Whether a macro of the class has every element type of the program."""
    if program == BUILTIN:
        return True
    return march.lacking_element(PROGRAMS[program], macro_class) is None


# fault variants of each class, each a maker of a fault from (rng, geometry, width)
def near_pair(rng, geometry):
    """Two different words, neighbours in address order or in the other order."""
    words = geometry.words
    step = 1 << geometry.column_bits if rng.random() < 0.5 and geometry.column_bits < geometry.address_bits else 1
    low = rng.randrange(words - step)
    return (low, low + step) if rng.random() < 0.5 else (low + step, low)


def sram_variants():
    """The SRAM model's classes, one placement of each coupling and decoder class."""
    chosen = [
        Variant("SAF", value=0),
        Variant("SAF", value=1),
        Variant("TF", "up"),
        Variant("TF", "down"),
        Variant("CFin", "up", None, "below", "near"),
        Variant("CFid", "down", 1, "above", "near"),
        Variant("AF", "other", None, "below", "near"),
        Variant("AF", "both", None, "above", "far"),
    ]
    return [(variant.name + ("" if variant.direction == "-" else f" {variant.direction}"),
             lambda rng, geometry, width, variant=variant: place(rng, variant, geometry, width))
            for variant in chosen]


def regfile_variants():
    def decoder(make):
        return lambda rng, geometry, width: make(*near_pair(rng, geometry))

    def up_coupling(inversion):
        def make(rng, geometry, width):
            word = rng.randrange(geometry.words - 1)
            return regfile.up_coupling(word, rng.randrange(width), rising=rng.random() < 0.5, inversion=inversion,
                                       value=rng.randrange(2))
        return make

    def interaction(step_name):
        def make(rng, geometry, width):
            step = 1 if step_name == "next word" else 1 << geometry.column_bits
            writer = rng.randrange(geometry.words - step)
            pair = (writer, writer + step) if rng.random() < 0.5 else (writer + step, writer)
            return regfile.port_interaction(*pair, rng.randrange(width))
        return make

    return sram_variants() + [
        ("read decoder other", decoder(regfile.read_decoder_other)),
        ("read decoder both", decoder(regfile.read_decoder_both)),
        ("write decoder other", decoder(regfile.write_decoder_other)),
        ("write decoder both", decoder(regfile.write_decoder_both)),
        ("up coupling inversion", up_coupling(True)),
        ("up coupling idempotent", up_coupling(False)),
        ("port interaction next word", interaction("next word")),
        ("port interaction next row", interaction("next row")),
    ]


def tcam_variants():
    def cell(plane, value):
        return lambda rng, geometry, width: tcam.stuck_cell(rng.randrange(geometry.words), rng.randrange(width),
                                                            value, plane)

    return [
        ("data cell stuck 0", cell(rec.PLANE_DATA, 0)),
        ("data cell stuck 1", cell(rec.PLANE_DATA, 1)),
        ("mask cell stuck 0", cell(rec.PLANE_MASK, 0)),
        ("mask cell stuck 1", cell(rec.PLANE_MASK, 1)),
        ("comparator at match", lambda rng, g, w: tcam.comparator(rng.randrange(g.words), rng.randrange(w), True)),
        ("comparator at mismatch", lambda rng, g, w: tcam.comparator(rng.randrange(g.words), rng.randrange(w), False)),
        ("match line at hit", lambda rng, g, w: tcam.match_line(rng.randrange(g.words), True)),
        ("match line at miss", lambda rng, g, w: tcam.match_line(rng.randrange(g.words), False)),
        ("encoder bit at 0", lambda rng, g, w: tcam.encoder(rng.randrange(g.address_bits), 0)),
        ("encoder bit at 1", lambda rng, g, w: tcam.encoder(rng.randrange(g.address_bits), 1)),
        ("multiple hit at 0", lambda rng, g, w: tcam.multi_hit(0)),
        ("multiple hit at 1", lambda rng, g, w: tcam.multi_hit(1)),
        ("mask without effect", lambda rng, g, w: tcam.mask_no_effect(rng.randrange(g.words), rng.randrange(w))),
        ("entry decoder other", lambda rng, g, w: tcam.decoder_other(*near_pair(rng, g))),
        ("entry decoder both", lambda rng, g, w: tcam.decoder_both(*near_pair(rng, g))),
    ]


VARIANTS = {SRAM: sram_variants(), REGFILE: regfile_variants(), TCAM: tcam_variants()}
# faults that only a search can find
SEARCH_ONLY = ("comparator at match", "comparator at mismatch", "match line at hit", "match line at miss",
               "encoder bit at 0", "encoder bit at 1", "multiple hit at 0", "multiple hit at 1",
               "mask without effect")


def group_geometry(boot, group):
    address_bits = 3 + (group + boot) % 3
    column_bits = min(address_bits - 1, (group // 2 + boot) % 3)
    latency = 1 + (group + 2 * boot) % 3
    return Geometry(address_bits, column_bits, latency, seed=3000 + 16 * boot + group)


def group_width(boot, group):
    """Data width of every test of a group, which is the key width of its TCAMs."""
    return rec.MEM_DATA_WIDTH if (group + boot) % 2 == 0 else 9 + (5 * group + 3 * boot) % 40


@dataclass
class Case:
    number: int
    macro_class: int
    program: str
    variant: str = "fault-free"
    background: int = rec.BG_SOLID
    fast_row: bool = False
    retry: bool = False
    repair: bool = False
    boot: int = 0
    entry: int = 0
    group: int = 0
    macro: int = 0
    first_macro: int = 0
    last_macro: int = 0
    fault: object = None
    whole: bool = False

    @property
    def geometry(self):
        return group_geometry(self.boot, self.group)

    @property
    def width(self):
        return group_width(self.boot, self.group)

    @property
    def classes(self):
        return {rec.DEFAULT_GROUP_CLASSES[number] for number in range(self.first_macro, self.last_macro + 1)}


def draw_cases(seed=CASE_SEED):
    """Every fault variant of every class under the built-in program and three stored programs,
    each class fault-free under every program and the TCAM also under every background, and
    the encoder faults at every bit of a TCAM, spread over boots whose groups hold all three
    classes."""
    rng = random.Random(seed)
    plans = []
    for macro_class, variants in VARIANTS.items():
        for program in CLASS_PROGRAMS[macro_class]:
            plans += [(macro_class, program, name) for name, _ in variants]
            plans.append((macro_class, program, "fault-free"))
    plans += [(TCAM, program, "fault-free") for program in CLASS_PROGRAMS[TCAM] for _ in range(3)]
    plans += [(TCAM, BUILTIN, f"encoder bit {bit} at {value}") for bit in range(3) for value in (0, 1)]
    rng.shuffle(plans)
    # ranges over every class, a fault in one of them
    whole = [(macro_class, BUILTIN, rng.choice(VARIANTS[macro_class])[0]) for macro_class in CLASS_NAMES
             for _ in range(2)]
    whole += [(rng.choice(tuple(CLASS_NAMES)), BUILTIN, "fault-free") for _ in range(2)]
    plans += whole
    count = len(plans)
    backgrounds = balanced(rng, list(range(4)), count)
    fast_rows = balanced(rng, [False, True], count)
    retries = balanced(rng, [False, False, False, True], count)
    repairs = balanced(rng, [False, False, False, True], count)
    cases = [
        Case(number, macro_class, program, variant, backgrounds[number], fast_rows[number], retries[number],
             repairs[number], whole=number >= count - len(whole))
        for number, (macro_class, program, variant) in enumerate(plans)
    ]

    # the fault-free TCAM cases of each program take the four backgrounds in turn
    for program in CLASS_PROGRAMS[TCAM]:
        clean = [case for case in cases if case.macro_class == TCAM and case.program == program
                 and case.variant == "fault-free"]
        for index, case in enumerate(clean):
            case.background = index % 4

    assign_boots(rng, cases)
    for case in cases:
        place_fault(rng, case)
    return cases


def assign_boots(rng, cases):
    """Boots, groups and macros of the cases: every case of a program that only one store holds
    goes to a boot with that store, the others to the least loaded boot. Each case takes a free
    position of its class, and a case whose program runs on the neighbouring classes spreads
    over free positions beside it, so that ranges mix the classes."""
    free = {(boot, group): set(range(rec.GROUP_MACROS)) for boot in range(BOOTS) for group in range(rec.NUM_GROUPS)}
    entries = Counter()
    span = range(WHOLE_RANGE[0], WHOLE_RANGE[1] + 1)
    for index, case in enumerate(case for case in cases if case.whole):
        boot, group = index % BOOTS, (5 * index) % rec.NUM_GROUPS
        entries[boot] += 1
        case.boot, case.group = boot, group
        case.macro = rng.choice([number for number in span if rec.DEFAULT_GROUP_CLASSES[number] == case.macro_class])
        case.first_macro, case.last_macro = WHOLE_RANGE
        free[(boot, group)] -= set(span)
    ordered = sorted(cases, key=lambda case: (case.program == BUILTIN or case.program == "March X", case.number))
    for case in ordered:
        if case.whole:
            continue
        boots = [boot for boot in range(BOOTS)
                 if case.program == BUILTIN or case.program in STORES[boot_store(boot)]]
        options = []
        for boot in boots:
            if entries[boot] >= MAX_ENTRIES:
                continue
            for group in range(rec.NUM_GROUPS):
                for macro in POSITIONS[case.macro_class]:
                    if macro in free[(boot, group)]:
                        options.append((entries[boot], rng.random(), boot, group, macro))
        assert options, f"no position left for case {case.number}"
        _, _, boot, group, macro = min(options)
        entries[boot] += 1
        case.boot, case.group, case.macro = boot, group, macro
        free[(boot, group)].discard(macro)
        case.first_macro = case.last_macro = macro

    for case in cases:
        if case.whole:
            continue
        space = free[(case.boot, case.group)]
        for _ in range(rng.randrange(5)):
            below = case.first_macro - 1
            if below in space and runs_on(case.program, rec.DEFAULT_GROUP_CLASSES[below]):
                space.discard(below)
                case.first_macro = below
        for _ in range(rng.randrange(4)):
            above = case.last_macro + 1
            if above in space and runs_on(case.program, rec.DEFAULT_GROUP_CLASSES[above]):
                space.discard(above)
                case.last_macro = above

    for boot in range(BOOTS):
        members = sorted((case for case in cases if case.boot == boot), key=lambda case: (case.macro, case.group))
        for entry, case in enumerate(members):
            case.entry = entry


def place_fault(rng, case):
    if case.variant == "fault-free":
        return
    geometry = case.geometry
    makers = dict(VARIANTS[case.macro_class])
    if case.variant in makers:
        case.fault = makers[case.variant](rng, geometry, case.width)
        return
    _, _, bit, _, value = case.variant.split()
    case.fault = tcam.encoder(min(int(bit), geometry.address_bits - 1), int(value))


def case_entry(case, group_faults):
    geometry = case.geometry
    starts, _ = store_layout(boot_store(case.boot))
    elements = program_elements(case.program)
    return ClassEntry(
        case.group,
        first_macro=case.first_macro,
        last_macro=case.last_macro,
        address_bits=geometry.address_bits,
        column_bits=geometry.column_bits,
        fast_row=case.fast_row,
        background=case.background,
        data_width=case.width,
        latency=geometry.latency,
        repair=case.repair,
        retry=case.retry,
        builtin=elements is None,
        elements=elements or march.MARCH_C_MINUS,
        program_start=starts.get(case.program, 0),
        watchdog=watchdog_units(case),
        faults=group_faults,
        memory_seed=geometry.seed,
    )


def watchdog_units(case):
    """Twice the cycles of the case's run, in units of 1,024 cycles, with room for the repair."""
    test = march.MarchTest(first_macro=case.first_macro, last_macro=case.last_macro,
                           address_bits=case.geometry.address_bits, data_width=case.width,
                           elements=program_elements(case.program) or march.MARCH_C_MINUS,
                           builtin=case.program == BUILTIN)
    cycles = sum(cycles for cycles, _ in march.operation_counts(test).values())
    return 2 * (cycles + 4_000) // rec.WDOG_UNIT_CYCLES + 4


class ClassEntry(MbistEntry):
    """An MBIST entry whose program lives in the scenario's shared store."""

    def records(self, scenario):
        return []


class ClassScenario(Scenario):
    """One boot: the store written once, then one entry per case in entry order."""

    def __init__(self, cases, store):
        super().__init__(rec.DEFAULT_BUILD)
        self.store = store
        faults = {}
        for case in cases:
            if case.fault is not None:
                faults.setdefault(case.group, {}).setdefault(case.macro, []).append(case.fault)
        for case in sorted(cases, key=lambda case: case.entry):
            assert self.add(case_entry(case, faults.get(case.group, {}))) == case.entry

    def table_records(self):
        _, words = store_layout(self.store)
        return image.microcode_records(0, words) + super().table_records()


def boot_outcomes(cases, boot):
    """The model's result of every case of a boot, by case number."""
    members = [case for case in cases if case.boot == boot]
    results = model_outcomes(ClassScenario(members, boot_store(boot)))
    return {case.number: results[case.entry] for case in members}


def describe(status, runs, cause, detail):
    fields = rec.mbist_detail_fields(detail)
    words = [f"{rec.STATUS_NAMES[status]}/{runs}"]
    if cause not in (rec.CAUSE_NONE, rec.CAUSE_MISMATCH):
        words.append(f"c{cause}")
    if fields["search"]:
        words.append(f"m{fields['macro']} s{fields['address']:#x} h{fields['hit']}{fields['multi_hit']} "
                     f"i{fields['index']:#x}")
    elif fields["fail_bits"]:
        words.append(f"m{fields['macro']} a{fields['address']:#04x} b{fields['low_bit']} n{fields['fail_bits']}")
    if fields["repair"] or fields["cam_overflow"]:
        words.append(f"r{fields['repair']}" + ("o" if fields["cam_overflow"] else ""))
    return " ".join(words)


def fault_text(fault):
    if fault is None:
        return "-"
    words = [fault.kind]
    for name in ("cell", "aggressor", "address", "other", "bit", "value"):
        value = getattr(fault, name)
        if value is not None and not (name == "value" and fault.kind in ("decoder_other", "decoder_both")):
            words.append(f"{name}={value}")
    if fault.plane:
        words.append("mask")
    return " ".join(words)


def table(cases, outcomes, records=None):
    head = (f"{'case':>4} {'ent':>3} {'grp':>3} {'range':<5} {'mac':>3} {'class':<13} {'lat':>3} {'words':>5} "
            f"{'width':>5} {'program':<16} {'background':<13} {'variant':<26} {'model':<30}")
    lines = [head + (" rtl" if records is not None else "")]
    for case in cases:
        result = outcomes[case.number]
        geometry = case.geometry
        line = (f"{case.number:>4} {case.entry:>3} {case.group:>3} {case.first_macro:>2}-{case.last_macro:<2} "
                f"{case.macro:>3} {CLASS_NAMES[case.macro_class]:<13} {geometry.latency:>3} {geometry.words:>5} "
                f"{case.width:>5} {case.program:<16} {BACKGROUND_NAMES[case.background]:<13} {case.variant:<26} "
                f"{describe(result['status'], result['runs'], result['cause'], result['detail']):<30}")
        if records is not None:
            record = records.get(case.entry)
            line += " " + (describe(record.status, record.runs, record.cause, record.detail) if record else "none")
        lines.append(line)
    return lines


def agreement(cases, outcomes, records):
    """Per class: cases, cases whose record equals the model's, detected by the model and by the
    design."""
    counts = {macro_class: Counter() for macro_class in CLASS_NAMES}
    for case in cases:
        want = outcomes[case.number]
        record = records.get(case.entry)
        counts[case.macro_class]["cases"] += 1
        counts[case.macro_class]["model detects"] += want["status"] != rec.STATUS_PASS
        if record is None:
            continue
        counts[case.macro_class]["design detects"] += record.status != rec.STATUS_PASS
        seen = (record.status, record.runs, record.cause, record.detail)
        counts[case.macro_class]["agree"] += seen == (want["status"], want["runs"], want["cause"], want["detail"])
    return counts


def content_problems(bench, scenario, outcomes_by_entry):
    """The final contents of every macro that the model's runs reach against the model's, both
    planes of a TCAM."""
    problems = []
    for index, entry in enumerate(scenario.entries):
        memories = outcomes_by_entry[index]["memories"]
        reached = {number for result in outcomes_by_entry[index]["run_results"]
                   for number, cycles in result.run.macro_cycles.items() if cycles}
        for number in sorted(reached):
            seen = bench.memory.macros[entry.group][number]
            want = memories[number]
            if seen is None:
                problems.append(f"entry {index}: group {entry.group} macro {number} never accessed")
                continue
            planes = (("data", "mask"), (seen.planes, want.planes)) if hasattr(want, "planes") else (
                ("main",), ((seen.main,), (want.main,)))
            for name, seen_words, want_words in zip(planes[0], *planes[1]):
                differ = [address for address in range(len(want_words)) if seen_words[address] != want_words[address]]
                if differ:
                    address = differ[0]
                    problems.append(f"entry {index}: group {entry.group} macro {number} {name} {address:#x} holds "
                                    f"{seen_words[address]:#x}, model {want_words[address]:#x} "
                                    f"({len(differ)} words differ)")
    return problems


def strobe_problems(strobes, scenario, outcomes_by_entry):
    """Strobes of every group against the model's operations, a paired cycle counting two."""
    problems = []
    wanted = Counter()
    for index, entry in enumerate(scenario.entries):
        wanted[entry.group] += sum(run.run.operations for run in outcomes_by_entry[index]["run_results"])
    for group in range(rec.NUM_GROUPS):
        if strobes.group_strobes[group] != wanted[group]:
            problems.append(f"group {group}: {strobes.group_strobes[group]} strobes, the model issues {wanted[group]}")
    return problems


def model_outcomes(scenario):
    """The model's result of every entry, with the macros it leaves."""
    results = {}
    repairs = bira.load_fuses(scenario.fuse_words).repairs
    for index, entry in enumerate(scenario.entries):
        microcode = {entry.program_start + offset: word for offset, word in enumerate(entry.program())}
        test = march.MarchTest.from_desc(entry.desc(), microcode)
        macros = entry.macros(repairs)
        result = march.mbist_test(macros, test, retry=entry.retry, program_fuses=scenario.fuse_program,
                                  group=entry.group, classes=entry.classes)
        result["memories"] = macros
        results[index] = result
    return results


async def run_session(bench, scenario, limit, extra_sources=0):
    """An off-line session of the scenario; returns the records, the model's results per entry,
    the strobe log and the problems found."""
    strobes = StrobeLog(bench)
    await offline.start(bench, scenario, fuse_program=scenario.fuse_program)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, limit)
    expected = scenario.expected(bench)
    records, problems = await offline.finish_session(bench, scenario, expected, extra_sources=extra_sources)
    results = model_outcomes(scenario)
    problems += strobe_problems(strobes, scenario, results)
    problems += content_problems(bench, scenario, results)
    return records, results, strobes, problems


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
@cocotb.parametrize(boot=tuple(range(BOOTS)))
async def class_sessions(dut, boot):
    """Groups of all three classes, tests of each class in one session on every engine, at read
    latencies 1 to 3 and the four backgrounds, fault-free and with faults: every record equals
    the model's, counted per class."""
    started = time.monotonic()
    every_case = draw_cases()
    cases = [case for case in every_case if case.boot == boot]
    bench = Bench(dut, seed=40 + boot)
    bench.unmeasured_counter_clocks()
    scenario = ClassScenario(cases, boot_store(boot))
    records, results, strobes, problems = await run_session(bench, scenario, 300_000)

    outcomes = {case.number: results[case.entry] for case in cases}
    by_entry = {record.entry: record for record in records}
    for line in table(cases, outcomes, by_entry):
        log.info("%s", line)
    for macro_class, counts in agreement(cases, outcomes, by_entry).items():
        log.info("boot %d, %s: %d cases, %d agree with the model, %d detected by the model, %d by the design",
                 boot, CLASS_NAMES[macro_class], counts["cases"], counts["agree"], counts["model detects"],
                 counts["design detects"])
    log.info("boot %d: up to %d groups strobed in one cycle", boot, strobes.most_groups)
    if strobes.most_groups < 2:
        problems.append("the tests of the session never ran on two engines at once")
    log.info("boot %d: %d cases, %d cycles, %.0f s", boot, len(cases), bench.cycle, time.monotonic() - started)
    offline.conclude(bench, problems)


# cycle counts at the top
# group: class, address bits, read latency, data width
COUNT_GROUPS = {0: (REGFILE, 12, 3, rec.MEM_DATA_WIDTH),
                1: (REGFILE, 8, 1, rec.MEM_DATA_WIDTH), 2: (REGFILE, 8, 2, rec.MEM_DATA_WIDTH),
                3: (REGFILE, 8, 3, rec.MEM_DATA_WIDTH), 4: (TCAM, 6, 1, rec.MEM_DATA_WIDTH),
                5: (TCAM, 6, 2, rec.MEM_DATA_WIDTH), 6: (TCAM, 6, 3, rec.MEM_DATA_WIDTH), 7: (TCAM, 5, 2, 23)}


def specified_cycles(macro_class, words, width):
    return 12 * words + 2 if macro_class == REGFILE else 30 * words + 2 * width


@cocotb.test(timeout_time=150_000 * CYCLE_NS, timeout_unit="ns")
async def class_cycle_counts(dut):
    """A fault-free register file of N words takes 12N + 2 cycles and a TCAM 30N + 2W, each plus at
    most 32, from the first strobe on the macro to its last result, at read latencies 1 to 3, on
    register files of 256 and 4,096 words and TCAMs of 64 entries and of 32 entries with 23-bit keys."""
    bench = Bench(dut, seed=52)
    bench.unmeasured_counter_clocks()
    scenario = Scenario(rec.DEFAULT_BUILD)
    for group, (macro_class, address_bits, latency, width) in COUNT_GROUPS.items():
        macro = POSITIONS[macro_class][0]
        cycles = specified_cycles(macro_class, 1 << address_bits, width)
        scenario.add(MbistEntry(group, first_macro=macro, last_macro=macro, address_bits=address_bits, column_bits=2,
                                latency=latency, data_width=width,
                                watchdog=2 * cycles // rec.WDOG_UNIT_CYCLES + 8))
    records, results, strobes, problems = await run_session(bench, scenario, 100_000)

    by_entry = {record.entry: record for record in records}
    measured = Counter()
    for index, entry in enumerate(scenario.entries):
        macro_class, address_bits, latency, width = COUNT_GROUPS[entry.group]
        words = 1 << address_bits
        test = entry.march_test()
        operations = march.macro_cycles(test, macro_class)
        formula = specified_cycles(macro_class, words, width)
        span = strobes.span(entry.group, entry.first_macro)
        count = strobes.strobes[(entry.group, entry.first_macro)]
        log.info("%s N=%d W=%d latency %d: %d cycles from the first strobe to the last result, %d strobes, "
                 "%d operation cycles, bound %d", CLASS_NAMES[macro_class], words, width, latency,
                 span or 0, count, operations, formula + march.CYCLE_SLACK)
        record = by_entry.get(index)
        if record is None or record.status != rec.STATUS_PASS:
            problems.append(f"fault-free {CLASS_NAMES[macro_class]} of {words} words: "
                            f"{record.describe() if record else 'no record'}")
        if operations != formula:
            problems.append(f"group {entry.group}: the model counts {operations} operation cycles, the "
                            f"specification {formula}")
        if span is None or span > formula + march.CYCLE_SLACK:
            problems.append(f"{CLASS_NAMES[macro_class]} at latency {latency}: {span} cycles, bound "
                            f"{formula + march.CYCLE_SLACK}")
        if span is not None and span < formula:
            problems.append(f"{CLASS_NAMES[macro_class]} at latency {latency}: {span} cycles, fewer than its "
                            f"{formula} operation cycles")
        if span is not None:
            measured[(macro_class, latency)] += 1
    for macro_class in (REGFILE, TCAM):
        missing = [latency for latency in (1, 2, 3) if not measured[(macro_class, latency)]]
        if missing:
            problems.append(f"{CLASS_NAMES[macro_class]} not measured at latency {missing}")
    offline.conclude(bench, problems)


# fault-free TCAMs of every size
SIZE_MACRO = POSITIONS[TCAM][0]


async def tcam_sizes(dut, sizes, seed):
    bench = Bench(dut, seed=seed)
    bench.unmeasured_counter_clocks()
    scenario = Scenario(rec.DEFAULT_BUILD)
    for group, address_bits in enumerate(sizes):
        words = 1 << address_bits
        cycles = 30 * words + 2 * rec.MEM_DATA_WIDTH
        scenario.add(MbistEntry(group, first_macro=SIZE_MACRO, last_macro=SIZE_MACRO, address_bits=address_bits,
                                column_bits=min(2, address_bits), latency=1 + group % 3, background=group % 4,
                                watchdog=2 * cycles // rec.WDOG_UNIT_CYCLES + 8))
    limit = 30 * (1 << max(sizes)) + 40_000
    records, results, strobes, problems = await run_session(bench, scenario, limit)
    for index, entry in enumerate(scenario.entries):
        record = next((record for record in records if record.entry == index), None)
        span = strobes.span(entry.group, SIZE_MACRO)
        operations = specified_cycles(TCAM, 1 << entry.address_bits, entry.data_width)
        log.info("TCAM of %d entries, latency %d, %s background: %s, %s cycles, bound %d", 1 << entry.address_bits,
                 entry.latency, BACKGROUND_NAMES[entry.background], record.describe() if record else "no record",
                 span, operations + march.CYCLE_SLACK)
        if record is None or record.status != rec.STATUS_PASS:
            problems.append(f"fault-free TCAM of {1 << entry.address_bits} entries: "
                            f"{record.describe() if record else 'no record'}")
        if march.macro_cycles(entry.march_test(), TCAM) != operations:
            problems.append(f"TCAM of {1 << entry.address_bits} entries: the model counts "
                            f"{march.macro_cycles(entry.march_test(), TCAM)} operation cycles, the specification "
                            f"{operations}")
        if span is None or not operations <= span <= operations + march.CYCLE_SLACK:
            problems.append(f"TCAM of {1 << entry.address_bits} entries took {span} cycles, its program "
                            f"{operations} plus at most {march.CYCLE_SLACK}")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def tcam_sizes_to_1024(dut):
    """TR-2: fault-free TCAMs of 2 to 1,024 entries pass the built-in program."""
    await tcam_sizes(dut, tuple(range(1, 11)), seed=53)


@cocotb.test(timeout_time=500_000 * CYCLE_NS, timeout_unit="ns")
async def tcam_sizes_largest(dut):
    """TR-2, long form: fault-free TCAMs of 2,048 and 4,096 entries pass the built-in program."""
    await tcam_sizes(dut, (11, 12), seed=54)


# fallback on the default classes
FALLBACK_FAULTS = {
    0: {POSITIONS[REGFILE][0]: [regfile.write_decoder_both(0x123, 0x124)]},
    1: {POSITIONS[TCAM][1]: [tcam.match_line(0x7A5, True)]},
}
# First failure of each faulty group as (macro, search, address, returned index), None where not
# checked. The write of 0x123 also sets 0x124, which up(r0,w1) then reads, and the stuck match line
# makes 0x7A5 the lowest hit of a later search.
FALLBACK_FAILURES = {
    0: (POSITIONS[REGFILE][0], 0, 0x124, None),
    1: (POSITIONS[TCAM][1], 1, None, 0x7A5),
}


def fallback_model_problems(group, result, faults):
    """The model's record of a fallback group against the outcome the specification gives."""
    fields = rec.mbist_detail_fields(result["detail"])
    if group not in faults:
        if (result["status"], result["runs"], result["cause"]) != (rec.STATUS_PASS, 1, rec.CAUSE_NONE):
            return [f"group {group}: the model fails a fault-free group: {describe(**record_fields(result))}"]
        return []
    macro, search, address, index = FALLBACK_FAILURES[group]
    problems = []
    if (result["status"], result["runs"], result["cause"]) != (rec.STATUS_FAIL, 1, rec.CAUSE_MISMATCH):
        problems.append(f"group {group}: the model gives {describe(**record_fields(result))}, not a failure")
    if (fields["macro"], fields["search"], fields["repair"]) != (macro, search, rec.REPAIR_DISABLED):
        problems.append(f"group {group}: the model names macro {fields['macro']}, search {fields['search']}, "
                        f"repair outcome {fields['repair']}, not macro {macro}, search {search}, outcome 3")
    if address is not None and fields["address"] != address:
        problems.append(f"group {group}: the model names address {fields['address']:#x}, not {address:#x}")
    if index is not None and (fields.get("hit"), fields.get("index")) != (1, index):
        problems.append(f"group {group}: the model returns hit {fields.get('hit')} index {fields.get('index')}, "
                        f"not a hit at {index:#x}")
    return problems


def record_fields(result):
    return {name: result[name] for name in ("status", "runs", "cause", "detail")}


async def fallback_session(dut, seed, faults):
    """Boot an image whose microcode record fails its CRC, so that the built-in schedule runs on
    macros of 4,096 words with the given faults; every record against the model, and every macro
    of a fault-free group within the bound of its own class program."""
    bench = Bench(dut, seed=seed)
    bench.unmeasured_counter_clocks()
    scenario = bootcheck.boot_scenario()
    microcode = next(i for i, unit in enumerate(scenario.records()) if unit[0] == rec.RECORD_MICROCODE)
    data = image.corrupt_crc(scenario.image(), microcode)
    boot = scenario.boot(data)
    assert boot.fallback
    strobes = StrobeLog(bench)
    scenario.configure(bench, data)
    bootcheck.configure_fallback_memories(bench, faults)
    await bench.power_on(fuse_trim=scenario.fuse_trim)
    await bench.apb.unlock()
    await offline.wait_boot(bench, 20_000)
    problems = []
    expected = {}
    tests = {}
    operations = Counter()
    for entry, desc in enumerate(boot.schedule):
        fields = rec.unpack_desc(desc)
        if fields["kind"] != rec.KIND_MBIST:
            continue
        group = fields["target"]
        test = march.MarchTest.from_desc(desc)
        classes = rec.group_classes(group)
        macros = march.build_macros(test, classes, seed=200 + group, faults=faults.get(group, {}))
        result = march.mbist_test(macros, test, classes=classes)
        problems += fallback_model_problems(group, result, faults)
        expected[entry] = rec.ResultRecord(entry, rec.KIND_MBIST, group, result["status"], result["runs"],
                                           result["cause"], 0, result["detail"])
        tests[group] = test
        operations[group] += sum(run.run.operations for run in result["run_results"])
    if sorted(tests) != list(range(rec.NUM_GROUPS)):
        problems.append(f"the built-in schedule marches groups {sorted(tests)}")
    await offline.wait_idle(bench, 2_400_000)
    records = await bench.apb.drain()
    by_entry = {record.entry: record for record in records}
    for entry, want in expected.items():
        seen = by_entry.get(entry)
        log.info("fallback entry %d: %s, model %s", entry, seen.describe() if seen else "no record", want.describe())
        if seen != want:
            problems.append(f"fallback entry {entry}: {seen.describe() if seen else 'no record'}, model "
                            f"{want.describe()}")

    # every position marched with the program of its own class
    spans = {}
    for group in range(rec.NUM_GROUPS):
        if strobes.group_strobes[group] != operations[group]:
            problems.append(f"group {group}: {strobes.group_strobes[group]} strobes, the model issues "
                            f"{operations[group]}")
        classes = rec.group_classes(group)
        for number in range(rec.GROUP_MACROS):
            span = strobes.span(group, number)
            if span is None:
                problems.append(f"group {group} macro {number} untested")
                continue
            if group in faults or group not in tests:
                continue
            low = march.macro_cycles(tests[group], classes[number])
            high = march.cycle_bound(tests[group], classes[number])
            spans.setdefault(classes[number], []).append(span)
            if not low <= span <= high:
                problems.append(f"group {group} macro {number} ({CLASS_NAMES[classes[number]]}): {span} cycles, "
                                f"its program {low} plus at most {march.CYCLE_SLACK}")
    for macro_class, values in sorted(spans.items()):
        log.info("fallback %s macros of 4,096 words: %d to %d cycles over %d macros", CLASS_NAMES[macro_class],
                 min(values), max(values), len(values))
    sources = await bench.apb.fault_status()
    wanted = offline.record_sources(records) | boot.fault_sources()
    if faults and not wanted >> rec.FAULT_MBIST_FAIL & 1:
        problems.append("no MBIST failure expected in FAULT_STATUS with faulty groups")
    if sources != wanted:
        problems.append(f"FAULT_STATUS {sources:#x}, expected {wanted:#x}")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=2_600_000 * CYCLE_NS, timeout_unit="ns")
async def fallback_fault_free_chip(dut):
    """TR-5: the built-in schedule marches every position with its class program, and a
    fault-free chip passes."""
    await fallback_session(dut, 55, {})


@cocotb.test(timeout_time=2_600_000 * CYCLE_NS, timeout_unit="ns")
async def fallback_faulty_regfile_and_tcam(dut):
    """TR-5: the built-in schedule fails a register file with a write decoder fault and a TCAM
    with a match line stuck at hit, with the records of the model."""
    await fallback_session(dut, 56, FALLBACK_FAULTS)


# bad inputs
@cocotb.test(timeout_time=100_000 * CYCLE_NS, timeout_unit="ns")
async def element_lacking_class(dut):
    """A stored program with an element that a macro of its range lacks fails with cause 16
    before the element issues anything there, with the macro in the record, repair outcome 3
    and the MBIST fail fault, also after an earlier failure and under retry."""
    bench = Bench(dut, seed=57)
    bench.unmeasured_counter_clocks()
    scenario = Scenario(rec.DEFAULT_BUILD)
    two_port = tuple(march.MARCH_X) + TWO_PORT_PAIR
    searches = (march.element("up", "w0"), march.element("up", "r0")) + tuple(march.TCAM_PROGRAM[12:14])
    walk = (march.tcam("up", "wd1", "wm0", solid=True), march.bit_walk("up", "s1-miss"))
    checked_walk = (march.element("up", "w0"), march.element("up", "r0")) + walk
    common = {"address_bits": 4, "column_bits": 1, "builtin": False}
    # a two-port element reaches an SRAM first
    scenario.add(MbistEntry(2, first_macro=10, last_macro=13, elements=two_port, program_start=0, latency=1,
                            **common))
    # a TCAM element after one-port elements have run on a register file, retried
    scenario.add(MbistEntry(3, first_macro=12, last_macro=14, elements=searches, program_start=6, latency=2,
                            retry=True, **common))
    # a TCAM element on an SRAM whose one-port elements found a fault
    scenario.add(MbistEntry(4, first_macro=11, last_macro=15, elements=checked_walk, program_start=10, latency=3,
                            faults={11: [march.stuck_at(5, 17, 1)]}, **common))
    # the same search elements on TCAMs alone pass
    scenario.add(MbistEntry(5, first_macro=14, last_macro=15, elements=walk, program_start=14, latency=1,
                            data_width=20, **common))
    records, results, strobes, problems = await run_session(bench, scenario, 60_000)
    for index, entry in enumerate(scenario.entries):
        record = next((record for record in records if record.entry == index), None)
        result = results[index]
        log.info("entry %d: %s, model %s", index, record.describe() if record else "no record",
                 describe(result["status"], result["runs"], result["cause"], result["detail"]))
    causes = [results[index]["cause"] for index in range(4)]
    if causes != [rec.CAUSE_CLASS_ELEMENT] * 3 + [rec.CAUSE_NONE]:
        problems.append(f"the model gives causes {causes}")

    # records and strobes as the specification gives them, apart from the model
    words = 1 << common["address_bits"]
    wanted = {
        0: ((rec.STATUS_FAIL, 1, rec.CAUSE_CLASS_ELEMENT), (10, 0, 0, 0, rec.REPAIR_DISABLED), {10: 6 * words}),
        1: ((rec.STATUS_FAIL, 2, rec.CAUSE_CLASS_ELEMENT), (12, 0, 0, 0, rec.REPAIR_DISABLED), {12: 4 * words}),
        2: ((rec.STATUS_FAIL, 1, rec.CAUSE_CLASS_ELEMENT), (11, 5, 17, 1, rec.REPAIR_DISABLED), {11: 2 * words}),
        3: ((rec.STATUS_PASS, 1, rec.CAUSE_NONE), (0, 0, 0, 0, rec.REPAIR_NONE), {14: 2 * words + 20, 15: 2 * words + 20}),
    }
    by_entry = {record.entry: record for record in records}
    for index, (outcome, detail, macro_strobes) in wanted.items():
        entry = scenario.entries[index]
        record = by_entry.get(index)
        if record is None:
            problems.append(f"entry {index}: no record")
            continue
        fields = rec.mbist_detail_fields(record.detail)
        seen = (fields["macro"], fields["address"], fields["low_bit"], fields["fail_bits"], fields["repair"])
        if (record.status, record.runs, record.cause) != outcome or seen != detail or fields["search"]:
            problems.append(f"entry {index}: {record.describe()}, specified {outcome} with macro, address, bit, "
                            f"count and repair {detail}")
        seen_strobes = {number: strobes.strobes[(entry.group, number)] for number in strobes.tested(entry.group)}
        if seen_strobes != macro_strobes:
            problems.append(f"entry {index}: strobes by macro {seen_strobes}, specified {macro_strobes}")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=100_000 * CYCLE_NS, timeout_unit="ns")
async def fuse_words_for_class_positions(dut):
    """Fuse words for a register file and a TCAM position are corrupt: FUSE_STATUS counts them,
    the corrupt-fuse fault is raised and neither collar takes a repair, while the word of an
    SRAM of the same group repairs it."""
    group = 6
    sram, regfile_position, tcam_position = 11, POSITIONS[REGFILE][1], POSITIONS[TCAM][0]
    bench = Bench(dut, seed=58)
    bench.unmeasured_counter_clocks()
    scenario = Scenario(rec.DEFAULT_BUILD)
    column_bits = 1
    scenario.fuse_words = [
        image.fuse_word(group * rec.GROUP_MACROS + regfile_position, rows=[2]),
        image.fuse_word(group * rec.GROUP_MACROS + sram, rows=[3]),
        image.fuse_word(group * rec.GROUP_MACROS + tcam_position, columns=[5]),
    ]
    faults = {
        sram: [march.stuck_at(3 << column_bits, 40, 1)],
        regfile_position: [march.stuck_at(2 << column_bits, 9, 0)],
    }
    entry = MbistEntry(group, first_macro=sram, last_macro=tcam_position, address_bits=4, column_bits=column_bits,
                       latency=2, faults=faults, data_width=32)
    scenario.add(entry)
    fuses = bira.load_fuses(scenario.fuse_words)
    await offline.start(bench, scenario)
    await offline.wait_boot(bench, 20_000)
    await bench.until(lambda: bench.memory.updates[group], 8_000, "repair chain update")
    problems = []
    if fuses.corrupt != 2:
        problems.append(f"the fuse model counts {fuses.corrupt} corrupt words, not the two class positions")
    status = rec.FUSE_STATUS_LAYOUT.unpack(await bench.apb.read(rec.REG_FUSE_STATUS))
    if status != {"done": 1, "corrupt": fuses.corrupt}:
        problems.append(f"FUSE_STATUS {status}, fuse model {fuses.corrupt} corrupt")
    for number in range(rec.GROUP_MACROS):
        macro = group * rec.GROUP_MACROS + number
        want = fuses.repairs.get(macro, rec.Repair.empty(macro))
        seen = bench.memory.active[group][number]
        if (seen.rows, seen.columns) != (want.rows, want.columns):
            problems.append(f"collar {macro} holds {seen}, fuse model {want}")
    await offline.wait_idle(bench, 60_000)
    expected = scenario.expected(bench)
    records, session_problems = await offline.finish_session(bench, scenario, expected,
                                                             extra_sources=1 << rec.FAULT_FUSE_CRC)
    problems += session_problems
    log.info("class position fuse words: %s, record %s", status,
             records[0].describe() if records else "none")

    # the register file keeps its fault because its fuse word was dropped, and r1 of up(r1,w0) finds it
    fields = rec.mbist_detail_fields(expected[0].detail)
    want = (rec.STATUS_FAIL, regfile_position, 2 << column_bits, 9, 1, rec.REPAIR_DISABLED)
    seen = (expected[0].status, fields["macro"], fields["address"], fields["low_bit"], fields["fail_bits"],
            fields["repair"])
    if seen != want:
        problems.append(f"the model gives status, macro, address, bit, count and repair {seen}, specified {want}")
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=150_000 * CYCLE_NS, timeout_unit="ns")
async def repair_over_mixed_ranges(dut):
    """Repair enabled over ranges that mix classes: an SRAM fault is repaired and verified, a
    register file or TCAM failure ends with repair outcome 3 and no fuse request, and both in one
    range give the outcome of the model."""
    bench = Bench(dut, seed=59)
    bench.unmeasured_counter_clocks()
    scenario = Scenario(rec.DEFAULT_BUILD)
    scenario.fuse_program = True
    common = {"address_bits": 5, "column_bits": 2, "repair": True}
    scenario.add(MbistEntry(7, first_macro=10, last_macro=14, latency=1,
                            faults={11: [march.stuck_at(0x0D, 60, 1)]}, **common))
    scenario.add(MbistEntry(8, first_macro=11, last_macro=15, latency=2,
                            faults={13: [regfile.write_decoder_other(6, 7)]}, **common))
    scenario.add(MbistEntry(9, first_macro=12, last_macro=15, latency=3, data_width=24,
                            faults={15: [tcam.comparator(0x11, 3, False)]}, **common))
    scenario.add(MbistEntry(10, first_macro=10, last_macro=15, latency=2, retry=True,
                            faults={10: [march.stuck_at(0x13, 100, 0)], 14: [tcam.multi_hit(0)]}, **common))
    records, results, strobes, problems = await run_session(bench, scenario, 100_000)
    programs = sorted(word for result in results.values() for word in result["fuse_programs"])
    seen = sorted(word for _, word in bench.fuses.programs)
    if seen != programs:
        problems.append(f"fuse program requests {[hex(word) for word in seen]}, model "
                        f"{[hex(word) for word in programs]}")
    outcomes = []
    for index, entry in enumerate(scenario.entries):
        result = results[index]
        outcomes.append(rec.mbist_detail_fields(result["detail"])["repair"])
        record = next((record for record in records if record.entry == index), None)
        log.info("entry %d, macros %d to %d: %s, model %s", index, entry.first_macro, entry.last_macro,
                 record.describe() if record else "no record",
                 describe(result["status"], result["runs"], result["cause"], result["detail"]))
        for number in range(entry.first_macro, entry.last_macro + 1):
            active = bench.memory.active[entry.group][number]
            want = result["memories"][number].repair
            if (active.rows, active.columns) != (want.rows, want.columns):
                problems.append(f"group {entry.group} macro {number} collar holds {active}, model {want}")
    if outcomes != [rec.REPAIR_REPAIRED, rec.REPAIR_DISABLED, rec.REPAIR_DISABLED, rec.REPAIR_REPAIRED]:
        problems.append(f"the model gives repair outcomes {outcomes}")

    # only the SRAM repair whose verifying run passed is programmed
    statuses = [(results[index]["status"], results[index]["runs"]) for index in range(4)]
    if statuses != [(rec.STATUS_RETRIED, 2), (rec.STATUS_FAIL, 1), (rec.STATUS_FAIL, 1), (rec.STATUS_FAIL, 2)]:
        problems.append(f"the model gives status and runs {statuses}")
    programmed = sorted((word >> 64) & 0xFF for _, word in bench.fuses.programs)
    if programmed != [7 * rec.GROUP_MACROS + 11]:
        problems.append(f"fuse program requests for macros {programmed}, specified macro 123 only")
    failures = [(rec.mbist_detail_fields(results[index]["detail"])["macro"],
                 rec.mbist_detail_fields(results[index]["detail"])["search"]) for index in (1, 2, 3)]
    if failures != [(13, 0), (15, 1), (14, 1)]:
        problems.append(f"the model names macro and search {failures}")
    offline.conclude(bench, problems)
