"""Agreement of mbst_march with the reference model, one fault per run, over every program and
background of each class."""

import time
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import Event

from model import march
from model import regfile
from model import tcam
from model import records as rec
from tb_march import Bench, model_macros, wait_repair_ready

SRAM = rec.MACRO_SRAM
REGFILE = rec.MACRO_REGFILE
TCAM = rec.MACRO_TCAM
BACKGROUNDS = (rec.BG_SOLID, rec.BG_CHECKERBOARD, rec.BG_ROW_STRIPE, rec.BG_COLUMN_STRIPE)
BACKGROUND_NAMES = ("solid", "checkerboard", "row stripe", "column stripe")

# built-in first, then three stored programs of each class. A phase loads one stored program
# of every class, which fits the 32-word store.
PROGRAMS = {
    SRAM: (
        ("built-in", None),
        ("March X", march.MARCH_X),
        ("MATS+ down", march.mirror(march.MATS_PLUS)),
        ("March C- down", march.mirror(march.MARCH_C_MINUS)),
    ),
    REGFILE: (
        ("built-in", None),
        ("mirrored", march.RF_MIRRORED),
        ("inverted", march.RF_INVERTED),
        ("March SS two-port", march.RF_MARCH_SS_TWO_PORT),
    ),
    TCAM: (
        ("built-in", None),
        ("inverted", march.TCAM_INVERTED),
        ("MATS", march.TCAM_MATS),
        ("searches", march.TCAM_SEARCHES),
    ),
}
PHASES = len(PROGRAMS[SRAM])

POSITIONS = {SRAM: (3, 7), REGFILE: (12, 13), TCAM: (14, 15)}
SRAM_CLASSES = ("stuck-at 0", "stuck-at 1", "transition up", "transition down", "coupling inversion",
                "coupling idempotent", "decoder other", "decoder both")

# small macros: 16 words in rows of two, TCAM keys of 12 bits
ADDRESS_BITS = 4
COLUMN_BITS = 1
TCAM_WIDTH = 12
SRAM_WIDTH = 40


def fault_list(macro_class):
    """(class name, fault) of every single fault of the catalogue of a macro class."""
    if macro_class == TCAM:
        catalogue = tcam.fault_catalogue(ADDRESS_BITS, TCAM_WIDTH)
    else:
        catalogue = regfile.fault_catalogue(ADDRESS_BITS, COLUMN_BITS)
        if macro_class == SRAM:
            catalogue = {name: catalogue[name] for name in SRAM_CLASSES}
    return [(name, fault) for name, faults in catalogue.items() for fault in faults]


@dataclass
class Run:
    macro_class: int
    fault_class: str
    fault_number: int
    fault: object
    phase: int
    background: int
    fast_row: bool
    latency: int
    group: int = None
    position: int = None
    seen_detected: bool = None
    model_detected: bool = None
    problems: list = field(default_factory=list)

    @property
    def program(self):
        return PROGRAMS[self.macro_class][self.phase][0]

    @property
    def agreed(self):
        return not self.problems

    def describe(self):
        order = "fast row" if self.fast_row else "fast column"
        return (f"{rec.MACRO_CLASS_NAMES[self.macro_class]} {self.fault_class} #{self.fault_number} "
                f"({self.fault}), {self.program}, {BACKGROUND_NAMES[self.background]}, {order}, "
                f"latency {self.latency}, group {self.group} position {self.position}")


def cross_product():
    """Every single fault under every program, background and address order of its class."""
    runs = []
    for macro_class in (TCAM, REGFILE, SRAM):
        numbers = {}
        for name, fault in fault_list(macro_class):
            number = numbers[name] = numbers.get(name, -1) + 1
            for phase in range(PHASES):
                for background in BACKGROUNDS:
                    for fast_row in (False, True):
                        latency = 1 + len(runs) % 3
                        runs.append(Run(macro_class, name, number, fault, phase, background, fast_row, latency))
    return runs


def march_test(run, number):
    width = {SRAM: SRAM_WIDTH, REGFILE: rec.MEM_DATA_WIDTH, TCAM: TCAM_WIDTH}[run.macro_class]
    elements = PROGRAMS[run.macro_class][run.phase][1]
    settings = {"elements": elements, "builtin": False} if elements is not None else {}
    return march.MarchTest(first_macro=number, last_macro=number, address_bits=ADDRESS_BITS,
                           column_bits=COLUMN_BITS, fast_row=run.fast_row, background=run.background,
                           data_width=width, read_latency=run.latency, **settings)


def compare(bench, run, engine, group, test, done, since, errors_before):
    """Fills in the run's detection on both sides and every difference from the model."""
    model = march.mbist_run(model_macros(test, bench.faults, group), test)
    run.model_detected = model.run.detected
    run.seen_detected = done["status"] == rec.DONE_FAIL
    seen = (done["status"], done["cause"], done["detail_word"])
    want = (model.status, model.cause, model.detail)
    if seen != want:
        run.problems.append(
            f"record status {seen[0]} cause {seen[1]} detail {rec.mbist_detail_fields(seen[2])}, model status "
            f"{want[0]} cause {want[1]} detail {rec.mbist_detail_fields(want[2])}")

    saved = bench.fails[engine]
    bench.fails[engine] = [item for item in saved if item[0] >= since]
    try:
        bench.check_operations(group, test, since=since)
        bench.check_fail_stream(engine, group, test)
    except AssertionError as error:
        run.problems.append(str(error))
    finally:
        bench.fails[engine] = saved

    marker = f"group {group} "
    run.problems += [error for error in bench.errors[errors_before:] if marker in error]


async def engine_loop(bench, engine, queue, starts, finished):
    """Takes runs from the shared queue, one at a time, on the engine's own two groups."""
    turn = 0
    while queue:
        run = queue.pop(0)
        group = engine + rec.NUM_ENGINES * (turn % 2)
        number = POSITIONS[run.macro_class][turn % 2]
        turn += 1
        run.group, run.position = group, number
        test = march_test(run, number)
        bench.faults = {key: value for key, value in bench.faults.items() if key[0] != group}
        bench.faults[(group, number)] = [run.fault]
        bench.latency[group] = test.read_latency
        count = len(bench.done[engine]) + 1
        errors_before = len(bench.errors)
        bench.start(engine, group, test, program_start=starts.get(run.macro_class))
        done = await bench.wait_done(engine, count=count)
        compare(bench, run, engine, group, test, done, bench.start_cycle[engine], errors_before)
    finished.set()


def summary(runs):
    """Lines of agreement counts per class and per fault class."""
    lines = []
    for macro_class in (SRAM, REGFILE, TCAM):
        mine = [run for run in runs if run.macro_class == macro_class]
        if not mine:
            continue
        faults = len(fault_list(macro_class))
        shape = f"{faults} faults x {PHASES} programs x {len(BACKGROUNDS)} backgrounds x 2 orders"
        agreed = sum(run.agreed for run in mine)
        both = sum(bool(run.model_detected and run.seen_detected) for run in mine)
        lines.append(f"{rec.MACRO_CLASS_NAMES[macro_class]}: {shape}, agreed {agreed} / {len(mine)}, "
                     f"detected by both {both}, by the model {sum(bool(run.model_detected) for run in mine)}, "
                     f"by the RTL {sum(bool(run.seen_detected) for run in mine)}")
        names = list(dict.fromkeys(run.fault_class for run in mine))
        for name in names:
            cases = [run for run in mine if run.fault_class == name]
            detected = sum(bool(run.model_detected) for run in cases)
            lines.append(f"  {name}: agreed {sum(run.agreed for run in cases)} / {len(cases)}, "
                         f"model detects {detected}")
    return lines


@cocotb.test()
async def fault_agreement(dut):
    """Every single fault of the SRAM, register file and TCAM catalogues under the built-in program
    and three stored programs of its class, at each background: the record, the fail stream and
    every strobe agree with the model."""
    began = time.monotonic()
    bench = Bench(dut, use_model=False, ready_probability=0.8, seed=23)
    await bench.reset()
    await wait_repair_ready(dut)
    runs = cross_product()

    for phase in range(PHASES):
        starts = {}
        if phase:
            address = 0
            for macro_class in (SRAM, REGFILE, TCAM):
                program = PROGRAMS[macro_class][phase][1]
                await bench.write_program(address, march.encode_program(program))
                starts[macro_class] = address
                address += len(program)
        queue = [run for run in runs if run.phase == phase]
        events = [Event() for _ in range(rec.NUM_ENGINES)]
        for engine in range(rec.NUM_ENGINES):
            cocotb.start_soon(engine_loop(bench, engine, queue, starts, events[engine]))
        for event in events:
            await event.wait()

    for line in summary(runs):
        dut._log.info(line)
    dut._log.info("%d runs in %d cycles, %.0f s", len(runs), bench.cycle, time.monotonic() - began)
    differing = [run for run in runs if not run.agreed]
    for run in differing[:20]:
        dut._log.error("%s: %s", run.describe(), "; ".join(problem.splitlines()[0] for problem in run.problems))
    assert all(run.seen_detected is not None for run in runs), "runs without a completion"
    for macro_class in (SRAM, REGFILE, TCAM):
        assert any(run.model_detected for run in runs if run.macro_class == macro_class), \
            f"no {rec.MACRO_CLASS_NAMES[macro_class]} fault reached the model"
    assert not differing, f"{len(differing)} of {len(runs)} runs differ from the model"
    bench.finish()
