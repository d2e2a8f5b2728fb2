"""cocotb tests of mbst_march, run through mbst_march_tb."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, First, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from env.collar_rules import broken_rules, built_classes
from env.ports import reader
from env.unit_bench import wait_count
from env.scan import bits
from model import march
from model import regfile
from model import tcam
from model import records as rec


CLOCK_PS = 2500
ALL_ENGINES = (1 << rec.NUM_ENGINES) - 1
PORTS = ("o_mem_test", "o_mem_en", "o_mem_we", "o_mem_sel", "o_mem_addr", "o_mem_wdata", "o_mem_rd", "o_mem_rd_addr",
         "o_mem_plane", "o_mem_search", "o_fail_valid", "o_fail_ready", "o_fail", "o_done_valid", "o_done",
         "o_fault_events")


def field_of(bus, index, width):
    return (bus >> (index * width)) & ((1 << width) - 1)


class Bench:
    """Clocked testbench: collar models, fail stream answers and monitors.

    One coroutine drives every input right after the clock edge and samples
    every output in the read-only phase of the same cycle, so cycle numbers
    are exact and nothing races. The group bus rules of each class are
    checked in every sampled cycle, and finish() fails a test whose
    sampling missed cycles.
    """

    def __init__(self, dut, use_model=True, ready_probability=1.0, seed=1):
        self.dut = dut
        self.use_model = use_model
        self.ready_probability = ready_probability
        self.rng = random.Random(seed)
        self.faults = {}
        self.macros = {}
        self.classes = rec.DEFAULT_GROUP_CLASSES
        self.group_classes = [rec.group_classes(group) for group in range(rec.NUM_GROUPS)]
        self.tests = {}
        self.latency = [1] * rec.NUM_GROUPS
        self.cycle = 0
        self.rdata = 0
        self.rdata_driven = -1
        self.results = {"hit": 0, "multi": 0, "index": 0}
        self.driven_results = {}
        self.pending_reads = {}
        self.strobes = {group: [] for group in range(rec.NUM_GROUPS)}
        self.fails = {engine: [] for engine in range(rec.NUM_ENGINES)}
        self.done = {engine: [] for engine in range(rec.NUM_ENGINES)}
        self.done_events = {engine: Event() for engine in range(rec.NUM_ENGINES)}
        self.start_cycle = {}
        self.start_queue = []
        self.abort_cycles = {}
        self.responses = {}
        self.answer = {engine: self.default_answer for engine in range(rec.NUM_ENGINES)}
        self.response_delay = (1, 1)
        self.fault_events = []
        self.errors = []
        self.test_previous = 0
        self.reset_request = 0
        self.reset_low = False
        self.check_idle = False
        self.release_cycle = None
        self.last_read_due = [0] * rec.NUM_GROUPS
        self.sampled = 0
        self.run_began = None
        missing = [name for name in PORTS if not hasattr(dut, name)]
        assert not missing, f"the bench cannot see {', '.join(missing)}"
        self.ports = {name: reader(getattr(dut, name)) for name in PORTS}

        # the models and the rules use the default table, which must be the one built
        built = built_classes(dut.u_march)
        assert built == rec.MACRO_CLASS_DEFAULT, f"MACRO_CLASS of the build is {built:#x}, not the default"

    @staticmethod
    def default_answer(entry):
        return rec.REPAIR_RESPONSE_LAYOUT.pack(outcome=rec.REPAIR_NONE)

    def set_faults(self, faults):
        """Faults by (group, macro); the collared macros start over with them."""
        self.faults = dict(faults)
        self.macros = {}

    def macro(self, group, number):
        """The collared macro of a position, of its class and of the size of the group's last
        test, seeded as march.build_macros seeds it."""
        if (group, number) not in self.macros:
            test = self.tests.get(group) or march.MarchTest(address_bits=rec.MEM_ADDR_WIDTH)
            self.macros[(group, number)] = march.new_macro(
                self.classes[number],
                test.address_bits,
                test.column_bits,
                test.data_width,
                seed=group * 31 + number,
                faults=self.faults.get((group, number), ()),
            )
        return self.macros[(group, number)]

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_PS, unit="ps").start())
        dut.i_rst_n.value = 0
        dut.i_use_model.value = int(self.use_model)
        dut.i_start_valid.value = 0
        dut.i_start.value = 0
        dut.i_abort.value = 0
        dut.i_done_ready.value = 0
        dut.i_ucode_write.value = 0
        dut.i_ucode_write_addr.value = 0
        dut.i_ucode_write_data.value = 0
        dut.i_mem_rdata.value = 0
        dut.i_mem_hit.value = 0
        dut.i_mem_multi_hit.value = 0
        dut.i_mem_hit_index.value = 0
        dut.i_model_fail_ready.value = 0
        dut.i_model_repair_valid.value = 0
        dut.i_model_repair.value = 0
        for _ in range(5):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        cocotb.start_soon(self.run())

    async def write_program(self, start, program):
        """Loads microcode words at start through the microcode write port."""
        dut = self.dut
        store = {}
        for offset, word in enumerate(program):
            await RisingEdge(dut.i_clk)
            store[start + offset] = word
            dut.i_ucode_write.value = 1
            dut.i_ucode_write_addr.value = start + offset
            dut.i_ucode_write_data.value = word
        await RisingEdge(dut.i_clk)
        dut.i_ucode_write.value = 0
        return store

    async def reset_pulse(self, cycles):
        """Holds reset for some cycles while the run loop keeps going; queued
        starts go out in the first cycle after it."""
        self.reset_request = cycles
        while self.reset_request or self.reset_low:
            await RisingEdge(self.dut.i_clk)

    def start(self, engine, group, test, program_start=None, run=0):
        desc = test.desc(group, program_start)
        self.start_queue.append((engine, group, test, rec.START_LAYOUT.pack(desc=desc, run=run)))

    def abort(self, engine, cycle):
        self.abort_cycles.setdefault(cycle, set()).add(engine)

    async def wait_done(self, engine, count=1, limit=200_000):
        """Returns at the clock edge after the count-th completion of the engine."""
        await wait_count(self.dut.i_clk, self.done_events[engine], self.done[engine], count, limit * CLOCK_PS,
                         f"engine {engine} did not complete within {limit} cycles")
        return self.done[engine][count - 1]

    async def run(self):
        dut = self.dut
        next_start = 0
        driven = {}

        def drive(handle, value):
            if driven.get(handle) != value:
                handle.value = value
                driven[handle] = value

        dut.i_done_ready.value = ALL_ENGINES
        self.run_began = get_sim_time("ps")
        while True:
            await RisingEdge(dut.i_clk)
            self.cycle += 1
            cycle = self.cycle

            # read data and search results due in this cycle
            due = self.pending_reads.pop(cycle, [])
            self.scramble_results(set(self.tests) - {group for group, _ in due})
            for group, value in due:
                if isinstance(value, tuple):
                    self.place_result(group, value)
                else:
                    shift = group * rec.MEM_DATA_WIDTH
                    self.rdata = (self.rdata & ~(((1 << rec.MEM_DATA_WIDTH) - 1) << shift)) | (value << shift)
            if self.rdata != self.rdata_driven:
                dut.i_mem_rdata.value = self.rdata
                self.rdata_driven = self.rdata
            for name, handle in (("hit", dut.i_mem_hit), ("multi", dut.i_mem_multi_hit),
                                 ("index", dut.i_mem_hit_index)):
                if self.driven_results.get(name) != self.results[name]:
                    handle.value = self.results[name]
                    self.driven_results[name] = self.results[name]

            # reset in mid-run; outputs must be idle in every cycle after a
            # cycle with reset low
            self.check_idle = self.reset_low
            if self.reset_request:
                dut.i_rst_n.value = 0
                self.reset_low = True
                self.reset_request -= 1
            elif self.reset_low:
                dut.i_rst_n.value = 1
                self.reset_low = False
                self.release_cycle = cycle
                self.pending_reads.clear()
                self.responses.clear()
                self.last_read_due = [0] * rec.NUM_GROUPS

            # starts, at most one every second cycle
            start_valid = 0
            if self.start_queue and cycle >= next_start and not self.reset_low:
                engine, group, test, word = self.start_queue.pop(0)
                self.tests[group] = test
                for number in range(rec.GROUP_MACROS):
                    self.macros.pop((group, number), None)
                dut.i_start.value = word
                start_valid = 1 << engine
                self.start_cycle[engine] = cycle
                next_start = cycle + 2
            drive(dut.i_start_valid, start_valid)
            abort = 0
            for engine in self.abort_cycles.pop(cycle, set()):
                abort |= 1 << engine
            drive(dut.i_abort, abort)

            # testbench answers on the fail stream
            if self.ready_probability >= 1.0:
                ready = ALL_ENGINES
            else:
                ready = 0
                for engine in range(rec.NUM_ENGINES):
                    if self.rng.random() < self.ready_probability:
                        ready |= 1 << engine
            drive(dut.i_model_fail_ready, ready)
            response_valid = 0
            response_bus = 0
            for engine, payload in self.responses.pop(cycle, []):
                response_valid |= 1 << engine
                response_bus |= payload << (engine * rec.REPAIR_RESPONSE_W)
            drive(dut.i_model_repair_valid, response_valid)
            drive(dut.i_model_repair, response_bus)

            await ReadOnly()
            self.sample(cycle)

    def sample(self, cycle):
        port = self.ports
        self.sampled += 1
        test = port["o_mem_test"]()
        en = port["o_mem_en"]()
        rd = port["o_mem_rd"]()
        search = port["o_mem_search"]()
        plane = port["o_mem_plane"]()
        strobes = en | rd | search
        if self.check_idle and (test or strobes or plane or port["o_fail_valid"]() or port["o_done_valid"]()):
            self.errors.append(f"cycle {cycle}: output active in reset")
        # test mode rises at least a cycle before the first strobe and falls
        # only after the last read data has returned
        for group in bits(strobes & ~self.test_previous):
            self.errors.append(f"cycle {cycle}: group {group} strobed without test mode the cycle before")
        for group in bits(self.test_previous & ~test):
            if self.last_read_due[group] >= cycle and not self.check_idle:
                self.errors.append(f"cycle {cycle}: group {group} left test mode before its last read data")
        self.test_previous = test
        if strobes or plane:
            we = port["o_mem_we"]()
            self.group_bus(cycle, test, en, we, rd, search, plane, port["o_mem_sel"](), port["o_mem_addr"](),
                           port["o_mem_rd_addr"]() if rd else 0,
                           port["o_mem_wdata"]() if (we & en) or search else 0)

        valid = port["o_fail_valid"]()
        taken = valid & port["o_fail_ready"]() if valid else 0
        if taken:
            bus = port["o_fail"]()
            for engine in bits(taken):
                entry = rec.FAIL_LAYOUT.unpack(field_of(bus, engine, rec.FAIL_W))
                self.fails[engine].append((cycle, entry))
                if self.use_model and entry["kind"] != rec.FAIL_WORD:
                    delay = self.rng.randint(*self.response_delay)
                    payload = self.answer[engine](entry)
                    self.responses.setdefault(cycle + delay, []).append((engine, payload))

        done_valid = port["o_done_valid"]()
        if done_valid:
            bus = port["o_done"]()
            for engine in bits(done_valid):
                done = rec.DONE_LAYOUT.unpack(field_of(bus, engine, rec.DONE_W))
                done["detail_word"] = done["detail"]
                done["detail"] = rec.mbist_detail_fields(done["detail"])
                done["cycle"] = cycle
                self.done[engine].append(done)
                self.done_events[engine].set()

        events = port["o_fault_events"]()
        if events:
            self.fault_events.append((cycle, events))

    def group_bus(self, cycle, test, en, we, rd, search, plane, sel, addr, rd_addr, wdata):
        """The class rules on every group with a strobe or a plane select, then the strobes to
        the collars."""
        strobes = en | rd | search
        for group in bits(strobes | plane):
            number = field_of(sel, group, rec.MACRO_W)
            address = field_of(addr, group, rec.MEM_ADDR_WIDTH)
            rd_address = field_of(rd_addr, group, rec.MEM_ADDR_WIDTH)
            flags = ((en >> group) & 1, (we >> group) & 1, (rd >> group) & 1, (search >> group) & 1,
                     (plane >> group) & 1)
            broken = broken_rules(self.group_classes[group][number], *flags, same_word=address == rd_address)
            if broken:
                self.errors.append(f"cycle {cycle}: group {group} macro {number}: {', '.join(broken)}")
            if not (strobes >> group) & 1:
                continue
            if not (test >> group) & 1:
                self.errors.append(f"cycle {cycle}: strobe on group {group} outside test mode")
            self.collar(cycle, group, number, *flags, address, rd_address, field_of(wdata, group, rec.MEM_DATA_WIDTH))

    def finish(self):
        """Ends a test: the run loop sampled every clock cycle since it began, and no check
        found an error."""
        assert self.run_began is not None, "the bench never ran, so no strobe was checked"
        cycles = int(get_sim_time("ps") - self.run_began) // CLOCK_PS
        # the test may resume in a cycle that the run loop has not sampled yet
        assert cycles and self.sampled >= cycles - 1, f"strobes checked in {self.sampled} of {cycles} cycles"
        assert not self.errors, self.errors[:5]

    def collar(self, cycle, group, number, en, we, rd, search, plane, address, rd_address, data):
        """One cycle of strobes on a group: the macro model takes them, and the bench keeps the
        cycle's accesses in the model's form, a two-port write ahead of its read."""
        write = (address, data) if en and we else None
        read = rd_address if rd else address if en and not we else None
        key = data if search else None
        accesses = []
        if write is not None:
            accesses.append((march.WRITE, address, data, plane))
        if read is not None:
            accesses.append((march.READ, read, None, plane))
        if key is not None:
            accesses.append((march.SEARCH, address, key, plane))
        self.strobes[group].append((cycle, number, tuple(accesses)))
        try:
            value = self.macro(group, number).access(write=write, read=read, search=key, plane=plane)
        except (march.CollarError, IndexError) as error:
            self.errors.append(f"cycle {cycle}: group {group} macro {number}: {error}")
            return
        if read is not None or key is not None:
            due = cycle + self.latency[group]
            self.last_read_due[group] = due
            self.pending_reads.setdefault(due, []).append((group, value if read is not None else tuple(value)))

    def place_result(self, group, result):
        hit, multi, index = result
        for name, value, width in (("hit", int(hit), 1), ("multi", int(multi), 1),
                                   ("index", index, rec.MEM_ADDR_WIDTH)):
            shift = group * width
            self.results[name] = (self.results[name] & ~(((1 << width) - 1) << shift)) | (value << shift)

    def scramble_results(self, groups):
        """Random search results on groups without a result due, which the engines must not sample."""
        for group in groups:
            self.place_result(group, (self.rng.getrandbits(1), self.rng.getrandbits(1),
                                      self.rng.getrandbits(rec.MEM_ADDR_WIDTH)))

    # checks
    def check_operations(self, group, test, since=0):
        """Every strobe cycle of the group since a cycle against the model's accesses: action,
        address and plane of each access, the data of writes and the key of searches."""
        expected = list(march.march_accesses(test, self.classes))
        seen = [s for s in self.strobes[group] if s[0] >= since]
        assert len(seen) == len(expected), f"group {group}: {len(seen)} strobe cycles, model {len(expected)}"
        for index, ((cycle, macro, accesses), (m_macro, m_accesses)) in enumerate(zip(seen, expected)):
            got = [(action, address, plane) for action, address, _, plane in accesses]
            want = [(action, address, plane) for action, address, _, plane, _ in m_accesses]
            assert (macro, got) == (m_macro, want), (
                f"group {group} cycle {index} at {cycle}: got macro {macro} {got}, model macro {m_macro} {want}"
            )
            for (action, address, data, _), (_, _, m_data, _, _) in zip(accesses, m_accesses):
                if action != march.READ:
                    assert data == m_data, (
                        f"group {group} cycle {index}: data {data:#x} at {address:#x}, model {m_data:#x}"
                    )
        return seen

    def check_fail_stream(self, engine, group, test, run_passed=None):
        """The fail words, macro ends and run end of the engine against a model run of the test."""
        run = model_run(test, self.faults, group, self.classes)
        expected = [(f.macro, f.address, f.bits, int(f.search), int(f.uncovered)) for f in run.failures]
        entries = [entry for _, entry in self.fails[engine]]
        words = [(e["macro"], e["address"], e["bits"], e["search"], e["uncovered"])
                 for e in entries if e["kind"] == rec.FAIL_WORD]
        assert len(words) == len(expected), f"engine {engine}: {len(words)} fail words, model {len(expected)}"
        assert words == expected, f"engine {engine}: fail words differ from the model"
        # one macro end per finished macro, after its words, and one run end last
        ends = [e["macro"] for e in entries if e["kind"] == rec.FAIL_MACRO_END]
        assert ends == run.macros_done, f"engine {engine}: macro ends {ends}, model {run.macros_done}"
        current = test.first_macro
        for entry in entries[:-1]:
            assert entry["kind"] != rec.FAIL_RUN_END
            if entry["kind"] == rec.FAIL_WORD:
                assert entry["macro"] == current
            else:
                assert not entry["uncovered"], f"engine {engine}: macro end marked uncovered"
                current += 1
        last = entries[-1]
        assert last["kind"] == rec.FAIL_RUN_END
        assert (last["run_passed"], last["run_failed"], last["uncovered"]) == (
            int(not run.failed), int(run.failed), int(run.uncovered)
        ), f"engine {engine}: run end {last}, model failed {run.failed} uncovered {run.uncovered}"
        if run_passed is not None:
            assert run_passed == (not run.failed)
        return [(f.macro, f.address, f.bits) for f in run.failures]


def model_macros(test, faults, group, classes=rec.DEFAULT_GROUP_CLASSES):
    """Fresh macro models of a group with its faults, seeded as the bench seeds them."""
    positions = {number: list(faults.get((group, number), ())) for number in range(rec.GROUP_MACROS)}
    return march.build_macros(test, classes, seed=group, faults=positions)


def model_run(test, faults, group, classes=rec.DEFAULT_GROUP_CLASSES):
    return march.run_march(model_macros(test, faults, group, classes), test, classes)


def stuck_bit(group, macros, bit, value, address_bits):
    """A bit stuck in every word of some macros."""
    return {
        (group, number): [march.stuck_at(address, bit, value) for address in range(1 << address_bits)]
        for number in macros
    }


async def new_bench(dut, **kwargs):
    bench = Bench(dut, **kwargs)
    await bench.reset()
    return bench


@cocotb.test()
async def march_c_cycle_budget(dut):
    """March C- on 4,096-word macros at read latency 1, 2 and 3, each on its own engine and group
    and all three at once, with the repair unit answering."""
    bench = await new_bench(dut, use_model=False)
    if not int(dut.o_repair_ready.value):
        await First(RisingEdge(dut.o_repair_ready), Timer(5000 * CLOCK_PS, "ps"))
    assert int(dut.o_repair_ready.value), "repair unit never became ready"

    runs = {}
    for latency, (group, engine) in zip((1, 2, 3), ((5, 2), (6, 3), (7, 4))):
        test = march.MarchTest(address_bits=12, column_bits=2, read_latency=latency, repair_enable=True)
        bench.latency[group] = latency
        bench.start(engine, group, test)
        runs[latency] = (group, engine, test)

    problems = []
    for latency, (group, engine, test) in runs.items():
        done = await bench.wait_done(engine)
        words = 1 << test.address_bits
        budget = march.march_c_minus_budget(words)
        try:
            seen = bench.check_operations(group, test)
        except AssertionError as error:
            problems.append(f"latency {latency}: {error}")
            continue
        span = seen[-1][0] - seen[0][0] + 1
        cycles = done["cycle"] - bench.start_cycle[engine]
        dut._log.info(
            "latency %d: %d cycles from start to completion (10N + %d), budget %d, first strobe after %d",
            latency,
            cycles,
            cycles - 10 * words,
            budget,
            seen[0][0] - bench.start_cycle[engine],
        )
        if span != march.operations(test.elements) * words:
            problems.append(f"latency {latency}: operations not back to back, span {span}")
        if cycles > budget:
            problems.append(f"latency {latency}: {cycles} cycles exceed 10N + 32")
        if (done["status"], done["cause"]) != (rec.DONE_PASS, rec.CAUSE_NONE):
            problems.append(f"latency {latency}: status {done['status']} cause {done['cause']}")
        if done["detail"]["repair"] != rec.REPAIR_NONE:
            problems.append(f"latency {latency}: repair outcome {done['detail']['repair']}")
    assert not problems, "\n".join(problems)
    bench.finish()


BACKGROUND_CASES = [
    # group, background, fast_row, address_bits, column_bits, data_width, latency, first, last
    (0, rec.BG_SOLID, 0, 6, 2, 144, 1, 0, 1),
    (3, rec.BG_SOLID, 1, 6, 3, 17, 2, 2, 2),
    (4, rec.BG_CHECKERBOARD, 0, 5, 1, 144, 3, 0, 0),
    (7, rec.BG_CHECKERBOARD, 1, 6, 2, 100, 1, 10, 11),
    (9, rec.BG_ROW_STRIPE, 0, 5, 0, 144, 2, 5, 5),
    (10, rec.BG_ROW_STRIPE, 1, 6, 4, 1, 3, 1, 2),
    (12, rec.BG_COLUMN_STRIPE, 0, 6, 3, 143, 1, 3, 3),
    (15, rec.BG_COLUMN_STRIPE, 1, 5, 5, 72, 2, 0, 1),
]

# the end flag sits on the fifth element, so the sixth is never run
CUSTOM_PROGRAM = [
    march.element("down", "w1", "w0", "r0"),
    march.element("up", "r0", "w1", "r1", "w0", "w1"),
    march.element("down", "r1", "r1", "w0", "r0", "w1", "w0", "w1", "r1"),
    march.element("up", "r1", "w0"),
    march.element("down", "r0"),
    march.element("up", "w1"),
]
CUSTOM_CODE = [
    rec.pack_instr(list(ops), down=down, end=index == 4) for index, (down, ops) in enumerate(CUSTOM_PROGRAM)
]


@cocotb.test()
@cocotb.parametrize(builtin=[True, False])
async def backgrounds_and_orders(dut, builtin):
    """Every background and both address orders, eight engines at once."""
    bench = await new_bench(dut, ready_probability=0.7)
    bench.response_delay = (1, 4)
    start = None
    program = march.MARCH_C_MINUS
    if not builtin:
        start = 7
        store = await bench.write_program(start, CUSTOM_CODE)
        program = tuple(march.decode_program(store, start))
        assert len(program) == 5
    tests = {}
    for engine, case in enumerate(BACKGROUND_CASES):
        group, background, fast_row, address_bits, column_bits, width, latency, first, last = case
        test = march.MarchTest(
            first_macro=first,
            last_macro=last,
            address_bits=address_bits,
            column_bits=column_bits,
            fast_row=bool(fast_row),
            background=background,
            data_width=width,
            elements=program,
            read_latency=latency,
        )
        bench.latency[group] = latency
        tests[engine] = (group, test)
        bench.start(engine, group, test, program_start=start)
    for engine, (group, test) in tests.items():
        done = await bench.wait_done(engine)
        bench.check_operations(group, test)
        bench.check_fail_stream(engine, group, test, run_passed=True)
        assert (done["status"], done["cause"]) == (rec.DONE_PASS, rec.CAUSE_NONE), done
    bench.finish()
    assert not bench.fault_events


@cocotb.test()
async def stuck_column_latency3(dut):
    """Every read fails while the fail stream is slow: no fail word is lost."""
    bench = await new_bench(dut, ready_probability=0.2, seed=7)
    bench.response_delay = (1, 6)
    group, engine = 11, 6
    test = march.MarchTest(first_macro=3, last_macro=4, address_bits=6, column_bits=3, read_latency=3)
    faults = stuck_bit(group, (3, 4), 37, 0, test.address_bits)
    for key, more in stuck_bit(group, (3, 4), 90, 1, test.address_bits).items():
        faults[key] += more
    bench.set_faults(faults)
    bench.latency[group] = 3
    bench.start(engine, group, test)
    done = await bench.wait_done(engine, limit=400_000)
    seen = bench.check_operations(group, test)
    expected = bench.check_fail_stream(engine, group, test, run_passed=False)
    reads = sum(1 for op in march.march_operations(test) if op[1])
    assert len(expected) == reads, "fault set does not fail every read"

    # the slow stream filled the fail queue and held the march back
    span = seen[-1][0] - seen[0][0] + 1
    dut._log.info("%d operations in %d cycles", len(seen), span)
    assert span > 2 * len(seen), f"{len(seen)} operations in {span} cycles, the fail queue never filled"
    first = expected[0]
    detail = done["detail"]
    assert (done["status"], done["cause"]) == (rec.DONE_FAIL, rec.CAUSE_MISMATCH)
    assert (detail["macro"], detail["address"]) == first[:2]
    assert detail["low_bit"] == min(bits(first[2]))
    assert detail["fail_bits"] == bin(first[2]).count("1")
    bench.finish()


@cocotb.test()
async def stuck_column_full_macro(dut):
    """A 4,096-word macro at latency 3 where every read fails, stream always ready."""
    bench = await new_bench(dut, ready_probability=1.0, seed=3)
    group, engine = 1, 7
    test = march.MarchTest(address_bits=12, column_bits=2, read_latency=3)
    faults = stuck_bit(group, (0,), 5, 1, test.address_bits)
    faults[(group, 0)] += stuck_bit(group, (0,), 140, 0, test.address_bits)[(group, 0)]
    bench.set_faults(faults)
    bench.latency[group] = 3
    bench.start(engine, group, test)
    done = await bench.wait_done(engine)
    seen = bench.check_operations(group, test)
    bench.check_fail_stream(engine, group, test, run_passed=False)
    words = 1 << test.address_bits
    assert seen[-1][0] - seen[0][0] + 1 == march.operations(test.elements) * words, "fail stream stalled the march"
    assert done["status"] == rec.DONE_FAIL
    bench.finish()


@cocotb.test()
async def repair_outcome_and_cause(dut):
    """The run end answer sets the cause, the repair field and new_repair."""
    bench = await new_bench(dut)
    group = 2
    test = march.MarchTest(first_macro=0, last_macro=1, address_bits=4, column_bits=1)
    bench.set_faults({(group, 1): [march.stuck_at(9, 12, 1)]})
    response = rec.REPAIR_RESPONSE_LAYOUT

    def unrepairable(entry):
        if entry["kind"] == rec.FAIL_RUN_END:
            return response.pack(outcome=rec.REPAIR_UNREPAIRABLE, cam_overflow=1)
        return response.pack(outcome=rec.REPAIR_NONE)

    def repaired(entry):
        return response.pack(outcome=rec.REPAIR_REPAIRED, new_repair=int(entry["kind"] == rec.FAIL_RUN_END))

    bench.answer[0] = unrepairable
    bench.start(0, group, test)
    done = await bench.wait_done(0)
    assert (done["status"], done["cause"]) == (rec.DONE_FAIL, rec.CAUSE_UNREPAIRABLE)
    assert done["detail"]["repair"] == rec.REPAIR_UNREPAIRABLE and done["detail"]["cam_overflow"] == 1
    assert (done["detail"]["macro"], done["detail"]["address"], done["detail"]["low_bit"]) == (1, 9, 12)
    assert done["detail"]["fail_bits"] == 1

    # the same engine again, as a second run would be started
    bench.answer[0] = repaired
    bench.start(0, group, test, run=1)
    done = await bench.wait_done(0, count=2)
    assert (done["status"], done["cause"], done["new_repair"]) == (rec.DONE_FAIL, rec.CAUSE_MISMATCH, 1)
    assert done["detail"]["repair"] == rec.REPAIR_REPAIRED

    # a passing run keeps the answer in its record
    bench.answer[0] = lambda entry: response.pack(outcome=rec.REPAIR_REPAIRED)
    bench.set_faults({})
    bench.start(0, group, march.MarchTest(address_bits=4, column_bits=1))
    done = await bench.wait_done(0, count=3)
    assert (done["status"], done["cause"], done["new_repair"]) == (rec.DONE_PASS, rec.CAUSE_NONE, 0)
    assert done["detail"]["repair"] == rec.REPAIR_REPAIRED
    assert (done["detail"]["macro"], done["detail"]["address"], done["detail"]["fail_bits"]) == (0, 0, 0)
    bench.finish()


@cocotb.test()
async def abort_while_run_end_is_answered(dut):
    """An abort while the repair unit closes a failed run, as during its chain shift, ends the run
    as aborted with its first failing read. A passing run is complete once its run end is pushed."""
    bench = await new_bench(dut)
    bench.response_delay = (300, 300)
    group, engine = 13, 5
    test = march.MarchTest(first_macro=0, last_macro=1, address_bits=4, column_bits=1)
    response = rec.REPAIR_RESPONSE_LAYOUT
    bench.answer[engine] = lambda entry: response.pack(outcome=rec.REPAIR_REPAIRED,
                                                       new_repair=int(entry["kind"] == rec.FAIL_RUN_END))

    async def abort_after_run_end(count):
        while sum(entry["kind"] == rec.FAIL_RUN_END for _, entry in bench.fails[engine]) < count:
            await RisingEdge(dut.i_clk)
        run_end = bench.fails[engine][-1][0]
        bench.abort(engine, bench.cycle + 20)
        done = await bench.wait_done(engine, count=count, limit=5000)
        assert done["cycle"] >= run_end + 300, "completion before the run end answer"
        return done

    bench.set_faults({(group, 1): [march.stuck_at(6, 40, 1)]})
    bench.start(engine, group, test)
    done = await abort_after_run_end(1)
    assert (done["status"], done["cause"], done["new_repair"]) == (rec.DONE_ABORTED, rec.CAUSE_NONE, 1)
    assert (done["detail"]["macro"], done["detail"]["address"], done["detail"]["low_bit"]) == (1, 6, 40)
    assert done["detail"]["repair"] == rec.REPAIR_REPAIRED

    bench.set_faults({})
    bench.answer[engine] = lambda entry: response.pack(outcome=rec.REPAIR_NONE)
    bench.start(engine, group, test)
    done = await abort_after_run_end(2)
    assert (done["status"], done["cause"], done["new_repair"]) == (rec.DONE_PASS, rec.CAUSE_NONE, 0)
    bench.finish()


@cocotb.test()
async def abort_mid_run(dut):
    """An abort ends the run with a failed run end and releases the group."""
    bench = await new_bench(dut, ready_probability=0.5)
    group, engine = 8, 3
    test = march.MarchTest(first_macro=0, last_macro=3, address_bits=8, column_bits=2, read_latency=2)
    bench.latency[group] = 2
    bench.start(engine, group, test)
    await ClockCycles(dut.i_clk, 3000)
    abort_cycle = bench.cycle + 1
    bench.abort(engine, abort_cycle)
    done = await bench.wait_done(engine, limit=2000)
    assert (done["status"], done["cause"]) == (rec.DONE_ABORTED, rec.CAUSE_NONE)
    assert done["cycle"] - abort_cycle < 100, "abort took too long"
    entries = [entry for _, entry in bench.fails[engine]]
    assert entries[-1]["kind"] == rec.FAIL_RUN_END and entries[-1]["run_passed"] == 0
    # fault-free macros, so the aborted run found nothing to fail it
    assert entries[-1]["run_failed"] == 0
    last_strobe = bench.strobes[group][-1][0]
    assert last_strobe <= abort_cycle + 4, "strobes after the abort"
    for _ in range(10):
        await RisingEdge(dut.i_clk)
    assert not (int(dut.o_mem_test.value) >> group) & 1, "group still in test mode"

    # the engine runs again after the abort
    strobes_before = len(bench.strobes[group])
    short = march.MarchTest(address_bits=3, column_bits=1, read_latency=2)
    bench.start(engine, group, short)
    done = await bench.wait_done(engine, count=2)
    assert done["status"] == rec.DONE_PASS
    assert len(bench.strobes[group]) - strobes_before == len(list(march.march_operations(short)))
    # an abort after completion is ignored
    bench.abort(engine, bench.cycle + 2)
    for _ in range(10):
        await RisingEdge(dut.i_clk)
    assert len(bench.done[engine]) == 2
    bench.finish()


@cocotb.test()
async def microcode_parity_error(dut):
    """A stored instruction with bad parity fails the test that reads it."""
    bench = await new_bench(dut)
    start = 20
    program = (march.element("up", "w0"), march.element("up", "r0"), march.element("down", "r0"))
    await bench.write_program(start, march.encode_program(program))
    await RisingEdge(dut.i_clk)
    # flip one data bit of the second instruction in the store, each word carries a parity bit
    store = dut.u_march.store_r
    value = int(store.value)
    store.value = value ^ (1 << ((start + 1) * (rec.INSTR_W + 1) + 1))
    await RisingEdge(dut.i_clk)
    group = 6
    test = march.MarchTest(address_bits=3, column_bits=1, elements=program)
    bench.start(4, group, test, program_start=start)
    done = await bench.wait_done(4)
    assert (done["status"], done["cause"]) == (rec.DONE_FAIL, rec.CAUSE_MISMATCH)
    parity = [cycle for cycle, events in bench.fault_events if (events >> rec.FAULT_PARITY) & 1]
    assert len(parity) == 1, bench.fault_events
    # only the first element ran
    assert [s[2] for s in bench.strobes[group]] == [((march.WRITE, address, 0, 0),) for address in range(8)]
    entries = [entry for _, entry in bench.fails[4]]
    assert [e["kind"] for e in entries] == [rec.FAIL_RUN_END] and entries[0]["run_passed"] == 0
    assert entries[0]["run_failed"] == 1
    bench.finish()


@cocotb.test()
async def reset_mid_run(dut):
    """A reset in mid-run idles every port, and a start in the first cycle after it runs."""
    bench = await new_bench(dut, ready_probability=0.6)
    group, engine = 13, 0
    test = march.MarchTest(first_macro=0, last_macro=2, address_bits=8, column_bits=2, read_latency=3)
    bench.latency[group] = 3
    bench.set_faults(stuck_bit(group, (1,), 3, 1, test.address_bits))
    bench.start(engine, group, test)
    await ClockCycles(dut.i_clk, 4000)
    assert not bench.done[engine]
    fails_before = len(bench.fails[engine])
    assert fails_before > 0
    since = bench.cycle + 6
    short = march.MarchTest(address_bits=5, column_bits=1, read_latency=3)
    bench.start(engine, group, short)
    await bench.reset_pulse(4)
    assert bench.start_cycle[engine] == bench.release_cycle, "start not in the first cycle after reset"
    done = await bench.wait_done(engine)
    assert (done["status"], done["cause"]) == (rec.DONE_PASS, rec.CAUSE_NONE)
    bench.check_operations(group, short, since=since)
    entries = [entry for cycle, entry in bench.fails[engine] if cycle >= bench.release_cycle]
    assert [e["kind"] for e in entries] == [rec.FAIL_MACRO_END, rec.FAIL_RUN_END]
    bench.finish()


def first_strobe_and_last_result(bench, group, number):
    """First strobe cycle on a macro and the cycle its last read data or search result returns."""
    cycles = [(cycle, accesses) for cycle, macro, accesses in bench.strobes[group] if macro == number]
    results = [cycle for cycle, accesses in cycles if any(access[0] != march.WRITE for access in accesses)]
    return cycles[0][0], cycles[-1][0], max(results) + bench.latency[group]


async def wait_repair_ready(dut):
    if not int(dut.o_repair_ready.value):
        await First(RisingEdge(dut.o_repair_ready), Timer(5000 * CLOCK_PS, "ps"))
    assert int(dut.o_repair_ready.value), "repair unit never became ready"


def check_done(done, test, faults, group, classes=rec.DEFAULT_GROUP_CLASSES):
    """Status, cause and detail of a completion against a model run with repair analysis."""
    result = march.mbist_run(model_macros(test, faults, group, classes), test, classes=classes)
    got = (done["status"], done["cause"], done["detail_word"])
    want = (result.status, result.cause, result.detail)
    assert got == want, (
        f"group {group}: status {got[0]} cause {got[1]} detail {rec.mbist_detail_fields(got[2])}, model status "
        f"{want[0]} cause {want[1]} detail {rec.mbist_detail_fields(want[2])}"
    )
    return result


@cocotb.test()
async def class_cycle_budget(dut):
    """Built-in programs of a 4,096-word register file and a 4,096-entry TCAM of 144 bits at read
    latency 1, 2 and 3, with the repair unit answering: no stall, and the last result within the
    operation count plus 32 cycles of the first strobe."""
    bench = await new_bench(dut, use_model=False)
    await wait_repair_ready(dut)
    runs = []
    for index, latency in enumerate((1, 2, 3)):
        for macro_class, number in ((rec.MACRO_REGFILE, 12), (rec.MACRO_TCAM, 14)):
            group = 2 * index + (macro_class == rec.MACRO_TCAM)
            engine = group
            test = march.MarchTest(first_macro=number, last_macro=number, address_bits=12, column_bits=2,
                                   read_latency=latency)
            bench.latency[group] = latency
            bench.start(engine, group, test)
            runs.append((macro_class, latency, group, engine, test))

    problems = []
    for macro_class, latency, group, engine, test in runs:
        done = await bench.wait_done(engine, limit=400_000)
        name = rec.MACRO_CLASS_NAMES[macro_class]
        try:
            bench.check_operations(group, test)
        except AssertionError as error:
            problems.append(f"{name} latency {latency}: {error}")
            continue
        first, last, result = first_strobe_and_last_result(bench, group, test.first_macro)
        operations = march.macro_cycles(test, macro_class)
        cycles = result - first + 1
        words, width = test.words, test.data_width
        figure = "12N + 2" if macro_class == rec.MACRO_REGFILE else "30N + 2W"
        dut._log.info(
            "%s latency %d: %d cycles from the first strobe to the last result (%s + %d), %d from start to "
            "completion",
            name, latency, cycles, figure, cycles - operations, done["cycle"] - bench.start_cycle[engine],
        )
        if operations != (12 * words + 2 if macro_class == rec.MACRO_REGFILE else 30 * words + 2 * width):
            problems.append(f"{name}: model counts {operations} operation cycles")
        if last - first + 1 != operations:
            problems.append(f"{name} latency {latency}: strobes not back to back, span {last - first + 1}")
        if cycles > march.cycle_bound(test, macro_class):
            problems.append(f"{name} latency {latency}: {cycles} cycles exceed {figure} + 32")
        if (done["status"], done["cause"], done["detail"]["repair"]) != (rec.DONE_PASS, rec.CAUSE_NONE,
                                                                           rec.REPAIR_NONE):
            problems.append(f"{name} latency {latency}: completion {done}")
    assert not problems, "\n".join(problems)
    bench.finish()


# stored programs of each class: three that find every fault class, then a weaker one whose
# escapes the model must predict as well
REGFILE_PROGRAMS = (march.RF_MIRRORED, march.RF_INVERTED, march.RF_MARCH_SS_TWO_PORT, march.RF_MATS_TWO_PORT)
TCAM_PROGRAMS = (march.TCAM_INVERTED, march.TCAM_MATS, march.TCAM_PROGRAM, march.TCAM_WITHOUT_MASK_WALK)
REGFILE_START = 0
TCAM_START = 8
BACKGROUND_NAMES = ("solid", "checkerboard", "row stripe", "column stripe")


def class_fault_cases():
    """(class, name, faults, test settings) for every fault class of both models under each of the
    four backgrounds, register file faults in both address orders, the read latency rotating."""
    faults = []
    for fast_row in (False, True):
        for name, fault_list in regfile.fault_catalogue(4, 1).items():
            faults.append((rec.MACRO_REGFILE, name, fault_list,
                           {"address_bits": 4, "column_bits": 1, "data_width": 144, "fast_row": fast_row}))
    for name, fault_list in tcam.fault_catalogue(4, 12).items():
        faults.append((rec.MACRO_TCAM, name, fault_list,
                       {"address_bits": 4, "column_bits": 1, "data_width": 12, "fast_row": len(faults) % 2 == 1}))
    cases = []
    for background in range(4):
        for index, (macro_class, name, fault_list, settings) in enumerate(faults):
            cases.append((macro_class, name, fault_list,
                          dict(settings, background=background, read_latency=1 + (index + background) % 3)))
    return cases


@cocotb.test()
@cocotb.parametrize(stored=[0, 1, 2, 3, None])
async def class_faults(dut, stored):
    """Every fault class of the register file and TCAM models under the built-in programs and four
    stored programs of each class, with each background: fail words, macro and run ends, status,
    cause and detail as the model gives them, eight engines at a time."""
    bench = await new_bench(dut, use_model=False, ready_probability=0.8, seed=11)
    await wait_repair_ready(dut)
    starts = {rec.MACRO_REGFILE: None, rec.MACRO_TCAM: None}
    if stored is not None:
        programs = {rec.MACRO_REGFILE: REGFILE_PROGRAMS[stored], rec.MACRO_TCAM: TCAM_PROGRAMS[stored]}
        for macro_class, start in ((rec.MACRO_REGFILE, REGFILE_START), (rec.MACRO_TCAM, TCAM_START)):
            await bench.write_program(start, march.encode_program(programs[macro_class]))
            starts[macro_class] = start
    cases = class_fault_cases()
    detected = {}
    agreed = {}
    for batch in range(0, len(cases), rec.NUM_ENGINES):
        faults = {}
        runs = []
        for engine, (macro_class, name, fault_list, settings) in enumerate(cases[batch:batch + rec.NUM_ENGINES]):
            group = (batch // rec.NUM_ENGINES + engine) % rec.NUM_GROUPS
            number = 12 if macro_class == rec.MACRO_REGFILE else 14
            if stored is None:
                test = march.MarchTest(first_macro=number, last_macro=number, **settings)
            else:
                test = march.MarchTest(first_macro=number, last_macro=number, elements=programs[macro_class],
                                       builtin=False, **settings)
            faults[(group, number)] = fault_list
            runs.append((engine, group, test, macro_class, name))
        bench.set_faults(faults)
        counts = {}
        for engine, group, test, macro_class, _ in runs:
            bench.latency[group] = test.read_latency
            bench.start(engine, group, test, program_start=starts[macro_class])
            counts[engine] = len(bench.done[engine]) + 1
        for engine, group, test, macro_class, name in runs:
            done = await bench.wait_done(engine, count=counts[engine])
            since = bench.start_cycle[engine]
            bench.check_operations(group, test, since=since)
            fails = [item for item in bench.fails[engine] if item[0] >= since]
            saved = bench.fails[engine]
            bench.fails[engine] = fails
            try:
                bench.check_fail_stream(engine, group, test)
            finally:
                bench.fails[engine] = saved
            result = check_done(done, test, bench.faults, group)
            key = (rec.MACRO_CLASS_NAMES[macro_class], name, test.background)
            detected[key] = detected.get(key, False) or result.run.detected
            agreed[key] = agreed.get(key, 0) + 1

    # agreement matrix: every run above matched the model, or the test stopped there
    program = "built-in" if stored is None else f"stored {stored}"
    for class_name in sorted({key[0] for key in agreed}):
        keys = [key for key in agreed if key[0] == class_name]
        per_background = []
        for background, background_name in enumerate(BACKGROUND_NAMES):
            found = sum(detected[key] for key in keys if key[2] == background)
            total = sum(1 for key in keys if key[2] == background)
            per_background.append(f"{background_name} {found}/{total}")
        dut._log.info("%s program, %s: %d fault classes, %d runs agree with the model; detected per background: %s",
                      program, class_name, len({key[1] for key in keys}), sum(agreed[key] for key in keys),
                      ", ".join(per_background))
    assert len(agreed) == len({(key[0], key[1]) for key in agreed}) * 4, "a fault class missed a background"
    missed = sorted(key for key, found in detected.items() if not found)
    dut._log.info("%s program: missed %s", program, missed)
    if stored is None or stored < 3:
        assert not missed, f"the {program} programs miss {missed}"
    bench.finish()


LACKING_CASES = [
    # first, last, program, faults by position: a two-port element on an SRAM after two elements
    (10, 12, (march.element("up", "w0"), march.element("up", "r0"), march.two_port("up", "r0", "w1")), {}),
    # a TCAM element first on a register file, so nothing is issued
    (12, 14, (march.tcam("up", "wd0"), march.tcam("up", "rd0")), {}),
    # a failing read of an SRAM before its bit walk: the detail keeps the read
    (11, 14, (march.element("up", "w1"), march.element("down", "r1"), march.bit_walk("up", "s0-miss")),
     {11: [march.stuck_at(5, 7, 0)]}),
    # a register file failure, then a TCAM element on the next register file
    (12, 15, (march.element("up", "w0"), march.element("up", "r0"), march.tcam("up", "wd1", solid=True)),
     {12: [march.stuck_at(2, 3, 1)]}),
]


@cocotb.test()
async def class_lacks_element(dut):
    """A stored element that the class of a macro of the range lacks ends the test with cause 16
    before it issues anything on that macro, after the reads in flight."""
    bench = await new_bench(dut, use_model=False, ready_probability=0.7, seed=5)
    await wait_repair_ready(dut)
    start = 0
    runs = []
    faults = {}
    for engine, (first, last, program, positions) in enumerate(LACKING_CASES):
        group = 4 + engine
        test = march.MarchTest(first_macro=first, last_macro=last, address_bits=3, column_bits=1,
                               data_width=20, read_latency=1 + engine % 3, elements=program, builtin=False)
        await bench.write_program(start, march.encode_program(program))
        for number, fault_list in positions.items():
            faults[(group, number)] = fault_list
        runs.append((engine, group, test, start))
        start += len(program)
    bench.set_faults(faults)
    for engine, group, test, program_start in runs:
        bench.latency[group] = test.read_latency
        bench.start(engine, group, test, program_start=program_start)
    for engine, group, test, _ in runs:
        done = await bench.wait_done(engine)
        bench.check_operations(group, test)
        bench.check_fail_stream(engine, group, test)
        result = check_done(done, test, bench.faults, group)
        assert result.run.lacks is not None and done["cause"] == rec.CAUSE_CLASS_ELEMENT
        stop = result.run.lacks[0]
        dut._log.info("range %d to %d: stopped on macro %d, detail %s", test.first_macro, test.last_macro, stop,
                      done["detail"])
    bench.finish()


@cocotb.test()
@cocotb.parametrize(background=[rec.BG_SOLID, rec.BG_CHECKERBOARD, rec.BG_ROW_STRIPE, rec.BG_COLUMN_STRIPE])
async def mixed_range(dut, background):
    """The built-in programs over SRAM, register file and TCAM positions in one range, fault free
    and with a fault in each class, repair enabled for the SRAMs."""
    bench = await new_bench(dut, use_model=False, ready_probability=0.9, seed=background)
    await wait_repair_ready(dut)
    faulty = {
        (9, 10): [march.stuck_at(6, 5, 1)],
        (9, 13): regfile.fault_catalogue(4, 2)["port interaction row"],
        (9, 15): tcam.fault_catalogue(4, 16)["match line at miss"],
    }
    bench.set_faults(faulty)
    runs = []
    for engine, (group, fast_row) in enumerate(((8, False), (9, False), (10, True))):
        test = march.MarchTest(first_macro=10, last_macro=15, address_bits=4, column_bits=2, data_width=16,
                               fast_row=fast_row, background=background, read_latency=1 + engine,
                               repair_enable=True)
        bench.latency[group] = test.read_latency
        bench.start(engine, group, test)
        runs.append((engine, group, test))
    for engine, group, test in runs:
        done = await bench.wait_done(engine)
        bench.check_operations(group, test)
        bench.check_fail_stream(engine, group, test)
        result = check_done(done, test, bench.faults, group)
        dut._log.info("group %d: status %d cause %d detail %s", group, result.status, result.cause, done["detail"])
        if group == 9:
            assert result.status == rec.DONE_FAIL
        else:
            assert result.status == rec.DONE_PASS
    bench.finish()


@cocotb.test()
async def class_fail_queue_full(dut):
    """A register file whose every read fails and a TCAM whose every read and hit search fails,
    under a slow fail stream at read latency 3: two-port pairs and searches wait for queue room
    and no fail word is lost or reordered."""
    bench = await new_bench(dut, ready_probability=0.15, seed=13)
    bench.response_delay = (1, 5)
    address_bits = 4
    entries = range(1 << address_bits)
    faults = {
        (3, 13): [march.stuck_at(address, 9, 1) for address in entries]
        + [march.stuck_at(address, 71, 0) for address in entries],
        (5, 15): [tcam.stuck_cell(entry, 2, 1) for entry in entries]
        + [tcam.stuck_cell(entry, 4, 0) for entry in entries]
        + [tcam.match_line(entry, False) for entry in entries],
    }
    bench.set_faults(faults)
    runs = []
    for engine, (group, number, width) in enumerate(((3, 13, 144), (5, 15, 12))):
        test = march.MarchTest(first_macro=number, last_macro=number, address_bits=address_bits, column_bits=1,
                               data_width=width, read_latency=3, background=rec.BG_CHECKERBOARD)
        bench.latency[group] = 3
        bench.start(engine, group, test)
        runs.append((engine, group, test))
    for engine, group, test in runs:
        done = await bench.wait_done(engine, limit=400_000)
        seen = bench.check_operations(group, test)
        expected = bench.check_fail_stream(engine, group, test, run_passed=False)
        span = seen[-1][0] - seen[0][0] + 1
        dut._log.info("group %d: %d strobe cycles in %d cycles, %d fail words", group, len(seen), span,
                      len(expected))
        assert span > 2 * len(seen), f"group {group}: the fail queue never held the march back"
        assert done["status"] == rec.DONE_FAIL
    bench.finish()


@cocotb.test()
async def class_abort_mid_element(dut):
    """An abort inside a two-port element of a register file and inside the match walks of a TCAM:
    the strobes up to the abort follow the model, none come after it, and the run ends aborted."""
    bench = await new_bench(dut, ready_probability=0.6, seed=17)
    address_bits = 5
    words = 1 << address_bits
    cases = (
        # engine, group, position, operation cycles before the abort
        (2, 6, 12, 10 * words + words // 2),
        (5, 9, 14, 20 * words + 2 * words + words // 3),
    )
    runs = []
    for engine, group, number, cycles in cases:
        test = march.MarchTest(first_macro=number, last_macro=number, address_bits=address_bits, column_bits=2,
                               data_width=24, read_latency=2, background=rec.BG_ROW_STRIPE)
        bench.latency[group] = 2
        bench.start(engine, group, test)
        runs.append((engine, group, test, cycles))

    # bounded, so that a run that ends or stalls before its abort point fails the test
    async def abort_after(engine, group, cycles):
        for _ in range(4 * cycles + 1000):
            if len(bench.strobes[group]) >= cycles:
                bench.abort(engine, bench.cycle + 1)
                return bench.cycle + 1
            await RisingEdge(dut.i_clk)
        raise AssertionError(f"group {group}: {len(bench.strobes[group])} strobe cycles, abort point {cycles} not reached")

    aborts = [await abort_after(engine, group, cycles) for engine, group, _, cycles in runs]
    for (engine, group, test, _), abort_cycle in zip(runs, aborts):
        done = await bench.wait_done(engine, limit=5000)
        assert (done["status"], done["cause"]) == (rec.DONE_ABORTED, rec.CAUSE_NONE), done
        seen = bench.strobes[group]
        assert seen[-1][0] <= abort_cycle + 4, f"group {group}: strobes after the abort"
        expected = list(march.march_accesses(test, bench.classes))[:len(seen)]
        got = [(macro, [(action, address, plane) for action, address, _, plane in accesses])
               for _, macro, accesses in seen]
        want = [(macro, [(action, address, plane) for action, address, _, plane, _ in accesses])
                for macro, accesses in expected]
        assert got == want, f"group {group}: strobes before the abort differ from the model"
        entries = [entry for _, entry in bench.fails[engine]]
        assert [entry["kind"] for entry in entries] == [rec.FAIL_RUN_END]
        assert (entries[0]["run_passed"], entries[0]["run_failed"]) == (0, 0)
        dut._log.info("group %d: aborted after %d strobe cycles, completion %d cycles after the abort", group,
                      len(seen), done["cycle"] - abort_cycle)
    for _ in range(10):
        await RisingEdge(dut.i_clk)
    assert not int(dut.o_mem_test.value) & ((1 << 6) | (1 << 9)), "group still in test mode"
    bench.finish()


# group, position, strobes (enable, write, read, search, plane), read port address and the rules
# they break; the access strobe addresses word 2 throughout
STROBE_CASES = [
    (0, 12, (1, 0, 0, 0, 0), 5, ["read through the access strobe"]),
    (1, 3, (0, 0, 1, 0, 0), 5, ["read-port strobe"]),
    (2, 14, (0, 0, 1, 0, 0), 5, ["read-port strobe"]),
    (3, 14, (1, 0, 1, 0, 0), 5, ["read-port strobe", "more than one strobe"]),
    (4, 3, (1, 0, 1, 0, 0), 5, ["read-port strobe", "more than one strobe"]),
    (5, 13, (1, 1, 1, 0, 1), 5, ["plane select"]),
    (6, 14, (0, 0, 0, 1, 1), 5, ["plane select without an access strobe"]),
    (7, 12, (1, 1, 1, 0, 0), 5, []),
    (8, 14, (1, 0, 0, 0, 1), 5, []),
    (9, 14, (0, 0, 0, 1, 0), 5, []),
    (10, 3, (1, 0, 0, 0, 0), 5, []),
    (11, 15, (0, 0, 0, 0, 1), 5, ["plane select without an access strobe"]),
    (12, 13, (1, 1, 1, 0, 0), 2, ["read and write of one word"]),
    (13, 9, (1, 1, 0, 0, 0), 5, ["strobe on a position of class 3"]),
    (14, 1, (0, 0, 0, 1, 0), 5, ["search strobe"]),
]


@cocotb.test()
async def strobe_rules(dut):
    """The class rules of one cycle of the group bus reach the bench errors for every group,
    and a bench that cannot see its class table or its cycles fails."""
    bench = Bench(dut)
    assert built_classes(dut.u_march) == rec.MACRO_CLASS_DEFAULT
    try:
        built_classes(dut)
    except AssertionError:
        pass
    else:
        raise AssertionError("a unit without MACRO_CLASS gave a class table")
    try:
        bench.finish()
    except AssertionError:
        pass
    else:
        raise AssertionError("a bench that never ran passed its checks")

    bench.group_classes[13] = tuple(3 if number == 9 else kind for number, kind in enumerate(bench.classes))
    vectors = [0] * 5
    sel = addr = rd_addr = 0
    for group, number, strobes, read_address, _ in STROBE_CASES:
        for index, value in enumerate(strobes):
            vectors[index] |= value << group
        sel |= number << (group * rec.MACRO_W)
        addr |= 2 << (group * rec.MEM_ADDR_WIDTH)
        rd_addr |= read_address << (group * rec.MEM_ADDR_WIDTH)
    en, we, rd, search, plane = vectors
    test = (1 << rec.NUM_GROUPS) - 1
    bench.group_bus(1, test, en, we, rd, search, plane, sel, addr, rd_addr, 0)
    bench.group_bus(2, test & ~(1 << 10), 1 << 10, 0, 0, 0, 0, 3 << (10 * rec.MACRO_W), 0, 0, 0)
    for group, number, _, _, rules in STROBE_CASES:
        found = [error for error in bench.errors if error.startswith(f"cycle 1: group {group} macro {number}: ")]
        named = found[0].split(": ", 2)[2].split(", ") if found else []
        assert named == rules, f"group {group} macro {number}: {found}, expected {rules}"
    assert [error for error in bench.errors if error.startswith("cycle 2:")] == [
        "cycle 2: strobe on group 10 outside test mode"]
