"""Fault capture rate of mbst_bira behind the march engines, run through mbst_march_tb."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import First, ReadOnly, RisingEdge, Timer

from env.ports import reader
from model import bira, march
from model import records as rec

CLOCK_PS = 2500
ENGINE = 3
MACRO_W = 4
FAIL_W = rec.FAIL_W
DONE_W = rec.DONE_W
WRITE_ALLOWANCE = 16
# the writing read and the one behind it in the engine's intake
SHADOW = WRITE_ALLOWANCE + 2


def field(bus, index, width):
    return (bus >> (index * width)) & ((1 << width) - 1)


class Bench:
    def __init__(self, dut, group, test, macros, seed=1):
        self.dut = dut
        self.group = group
        self.test = test
        self.macros = macros
        self.rng = random.Random(seed)
        self.cycle = 0
        self.pending = {}
        self.start_word = None
        self.start_cycle = None
        self.first_access = None
        self.last_read_data = None
        self.operations = 0
        self.taken = []
        self.stalls = []
        self.done = None
        self.errors = []
        self.ports = {
            name: reader(getattr(dut, name))
            for name in ("o_mem_en", "o_mem_we", "o_mem_sel", "o_mem_addr", "o_mem_wdata", "o_fail_valid", "o_fail_ready",
                         "o_fail", "o_done_valid", "o_done")
        }

    async def reset(self):
        dut = self.dut
        # Clock and reset are set before the first evaluation, so the random
        # initial state never meets a clock edge out of reset.
        dut.i_clk.value = Immediate(0)
        dut.i_rst_n.value = Immediate(0)
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_PS, unit="ps").start(start_high=False))
        dut.i_use_model.value = 0
        for name in ("i_start_valid", "i_start", "i_abort", "i_ucode_write", "i_ucode_write_addr",
                     "i_ucode_write_data", "i_mem_rdata", "i_model_fail_ready", "i_model_repair_valid",
                     "i_model_repair"):
            getattr(dut, name).value = 0
        dut.i_done_ready.value = (1 << rec.NUM_ENGINES) - 1
        for _ in range(5):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        if not int(dut.o_repair_ready.value):
            await First(RisingEdge(dut.o_repair_ready), Timer(5000 * CLOCK_PS, "ps"))
        assert int(dut.o_repair_ready.value), "repair unit never became ready"

    async def load_program(self, start, words):
        dut = self.dut
        for offset, word in enumerate(words):
            await RisingEdge(dut.i_clk)
            dut.i_ucode_write.value = 1
            dut.i_ucode_write_addr.value = start + offset
            dut.i_ucode_write_data.value = word
        await RisingEdge(dut.i_clk)
        dut.i_ucode_write.value = 0

    async def run(self, desc, limit):
        dut = self.dut
        self.start_word = rec.START_LAYOUT.pack(desc=desc)
        width = rec.MEM_DATA_WIDTH
        rdata = 0
        for _ in range(limit):
            await RisingEdge(dut.i_clk)
            self.cycle += 1
            cycle = self.cycle
            if self.start_cycle is None:
                dut.i_start.value = self.start_word
                dut.i_start_valid.value = 1 << ENGINE
                self.start_cycle = cycle
            elif cycle == self.start_cycle + 1:
                dut.i_start_valid.value = 0
            if cycle in self.pending:
                value = self.pending.pop(cycle)
                rdata = value << (self.group * width)
                dut.i_mem_rdata.value = rdata
                self.last_read_data = cycle

            await ReadOnly()
            self.sample(cycle)
            if self.done is not None:
                return
        raise AssertionError(f"run not done within {limit} cycles")

    def sample(self, cycle):
        port = self.ports
        group = self.group
        if port["o_mem_en"]() >> group & 1:
            if self.first_access is None:
                self.first_access = cycle
            self.operations += 1
            macro = self.macros[field(port["o_mem_sel"](), group, MACRO_W)]
            address = field(port["o_mem_addr"](), group, rec.MEM_ADDR_WIDTH)
            if port["o_mem_we"]() >> group & 1:
                macro.write(address, field(port["o_mem_wdata"](), group, rec.MEM_DATA_WIDTH))
            else:
                self.pending[cycle + self.test.read_latency] = macro.read(address)

        valid = port["o_fail_valid"]() >> ENGINE & 1
        ready = valid and port["o_fail_ready"]() >> ENGINE & 1
        if ready:
            entry = field(port["o_fail"](), ENGINE, FAIL_W)
            self.taken.append((cycle, entry))
        elif valid:
            self.stalls.append(cycle)

        if port["o_done_valid"]() >> ENGINE & 1:
            word = field(port["o_done"](), ENGINE, DONE_W)
            self.done = {"cycle": cycle, **rec.DONE_LAYOUT.unpack(word)}

    def fail_words(self):
        words = []
        for cycle, entry in self.taken:
            fields = rec.FAIL_LAYOUT.unpack(entry)
            if fields["kind"] == rec.FAIL_WORD:
                words.append((cycle, fields["macro"], fields["address"], fields["bits"]))
        return words

    def stored_repair(self, macro):
        index = self.group * rec.GROUP_MACROS + macro
        word = int(self.dut.u_bira.g_repair.u_repair_ram.g_array.mem_r[index].value)
        return rec.Repair.unpack(word)


def build_macros(test, faults, seed):
    macros = {}
    for number in range(test.first_macro, test.last_macro + 1):
        macros[number] = march.Macro(test.address_bits, column_bits=test.column_bits, seed=seed * 31 + number)
        macros[number].inject(*faults.get(number, ()))
    return macros


async def measure(dut, group, test, faults, desc, program=None, seed=1, limit=400_000):
    """Runs one march with repair and checks it against the model: the fail words, the run's
    completion, the repair words written and the CAM write allowance."""
    expected = march.mbist_run(build_macros(test, faults, seed), test)

    bench = Bench(dut, group, test, build_macros(test, faults, seed), seed)
    await bench.reset()
    if program is not None:
        await bench.load_program(program[0], program[1])
    await bench.run(desc, limit)
    problems = []

    # fail words as the model reads them
    words = bench.fail_words()
    seen = [(macro, address, bits) for _, macro, address, bits in words]
    wanted = [(read.macro, read.address, read.bits) for read in expected.run.failures]
    if seen != wanted:
        problems.append(f"{len(seen)} fail words differ from the model's {len(wanted)}")

    # CAM writes, with the first failing read of each macro counted as one
    writes = []
    traces = {}
    for cycle, macro, address, bits in words:
        if macro not in traces:
            traces[macro] = bira.CamTrace(rec.Repair.empty(), test.column_bits)
        if traces[macro].read(address, bits):
            writes.append(cycle)

    # the trace agrees with the model's analysis
    for number, analysis in expected.outcomes.items():
        trace = traces.get(number, bira.CamTrace())
        if (trace.must_rows, trace.must_columns) != (analysis.must_rows, analysis.must_columns):
            problems.append(f"macro {number}: trace must-repair {trace.must_rows} {trace.must_columns}, "
                            f"model {analysis.must_rows} {analysis.must_columns}")

    # outcome and repair words
    done = bench.done
    if (done["status"], done["cause"], done["new_repair"]) != (expected.status, expected.cause, int(expected.new_repair)):
        problems.append(f"done {done}, model status {expected.status} cause {expected.cause} new {expected.new_repair}")
    if done["detail"] != expected.detail:
        problems.append(f"detail {done['detail']:#x}, model {expected.detail:#x}")
    for number, repair in expected.repairs.items():
        stored = bench.stored_repair(number)
        if (stored.rows, stored.columns) != (repair.rows, repair.columns):
            problems.append(f"macro {number}: repair RAM {stored.rows} {stored.columns}, model {repair.rows} {repair.columns}")

    # a stall only in the shadow of a CAM write, and at most the allowance per write
    unexplained = [c for c in bench.stalls if not any(w < c <= w + SHADOW for w in writes)]
    if unexplained:
        problems.append(f"{len(unexplained)} stall cycles away from any CAM write, first at {unexplained[0]}")
    if len(bench.stalls) > WRITE_ALLOWANCE * len(writes):
        problems.append(f"{len(bench.stalls)} stall cycles for {len(writes)} CAM writes")
    longest = longest_stall(bench.stalls)
    if longest > WRITE_ALLOWANCE:
        problems.append(f"the fail stream stalled for {longest} cycles in a row")
    dut._log.info("longest stall %d cycles", longest)
    return bench, expected, writes, problems


def longest_stall(cycles):
    longest = length = 0
    for index, cycle in enumerate(cycles):
        length = length + 1 if index and cycle == cycles[index - 1] + 1 else 1
        longest = max(longest, length)
    return longest


@cocotb.test()
@cocotb.parametrize(value=[0, 1])
async def march_c_stuck_column(dut, value):
    """March C- with one stuck-at column, repair enabled. The stuck-at-0 column runs on a
    4,096-word macro, the size the budget is given for, and the stuck-at-1 column on 512 words,
    because its reads past the first few CAM writes change nothing."""
    group, bit = 6, 77
    address_bits = 12 if value == 0 else 9
    test = march.MarchTest(address_bits=address_bits, column_bits=2, read_latency=1, repair_enable=True)
    words = 1 << test.address_bits
    faults = {0: [march.stuck_at(address, bit, value) for address in range(words)]}
    bench, expected, writes, problems = await measure(dut, group, test, faults, test.desc(group), seed=4)

    cycles = bench.last_read_data - bench.start_cycle + 1
    budget = march.march_c_minus_budget(words) + WRITE_ALLOWANCE * len(writes)
    dut._log.info(
        "stuck-at-%d column: %d cycles from start to last read data, %d CAM writes, budget %d (10N + %d), "
        "%d fail words, %d stall cycles, done after %d cycles",
        value, cycles, len(writes), budget, budget - 10 * words, len(bench.fail_words()), len(bench.stalls),
        bench.done["cycle"] - bench.start_cycle,
    )
    if bench.operations != 10 * words:
        problems.append(f"{bench.operations} operations, March C- has {10 * words}")
    if cycles > budget:
        problems.append(f"{cycles} cycles exceed the budget of {budget}")
    if expected.repairs.get(0) is None or expected.repairs[0].used_columns() != [bit]:
        problems.append(f"model does not repair column {bit}: {expected.repairs}")
    assert not problems, "\n".join(problems)


# every read of an element back to back, so failing reads arrive one per cycle
BACK_TO_BACK = (
    (march.UP, ((0, 0),)),
    (march.UP, ((1, 0),) * 8),
    (march.DOWN, ((1, 0),) * 4 + ((0, 1),) + ((1, 1),) * 3),
    (march.UP, ((1, 1),) * 8),
)


def random_faults(rng, test):
    """Stuck cells, now and then a stuck column or a stuck row, on every macro of the test."""
    words = 1 << test.address_bits
    columns = 1 << test.column_bits
    faults = {}
    for number in range(test.first_macro, test.last_macro + 1):
        cells = {}
        for _ in range(rng.randint(0, 5)):
            cells[(rng.randrange(words), rng.randrange(rec.MEM_DATA_WIDTH))] = rng.randint(0, 1)
        if rng.random() < 0.6:
            bit = rng.randrange(rec.MEM_DATA_WIDTH)
            for address in range(words):
                cells[(address, bit)] = rng.randint(0, 1) if rng.random() < 0.2 else 1
        if rng.random() < 0.4:
            row = rng.randrange(words // columns)
            for bit in rng.sample(range(rec.MEM_DATA_WIDTH), rng.randint(2, 9)):
                for column in range(columns):
                    cells[((row << test.column_bits) | column, bit)] = 1
        faults[number] = [march.stuck_at(address, bit, value) for (address, bit), value in cells.items()]
    return faults


@cocotb.test()
@cocotb.parametrize(seed=[21, 22, 23, 24])
async def back_to_back_reads(dut, seed):
    """Failing reads in consecutive cycles from random faults, against the model."""
    rng = random.Random(seed)
    group = rng.randrange(rec.NUM_GROUPS)
    test = march.MarchTest(
        first_macro=0,
        last_macro=2,
        address_bits=6,
        column_bits=rng.randint(1, 4),
        elements=BACK_TO_BACK,
        read_latency=rng.randint(1, 3),
        repair_enable=True,
    )
    start = 5
    program = (start, march.encode_program(BACK_TO_BACK))
    faults = random_faults(rng, test)
    desc = test.desc(group, start)
    bench, expected, writes, problems = await measure(dut, group, test, faults, desc, program=program, seed=seed)

    # the reads that changed nothing were taken at one a cycle
    words = bench.fail_words()
    runs = sum(1 for (a, *_), (b, *_) in zip(words, words[1:]) if b == a + 1)
    outcomes = {number: analysis.outcome for number, analysis in expected.outcomes.items()}
    dut._log.info(
        "seed %d: %d fail words, %d taken in the cycle after the one before, %d CAM writes, %d stall cycles, outcomes %s",
        seed, len(words), runs, len(writes), len(bench.stalls), outcomes,
    )
    if runs < len(words) // 2:
        problems.append(f"only {runs} of {len(words)} fail words followed the one before in the next cycle")
    assert not problems, "\n".join(problems)
