"""cocotb tests of mbst_bira, with a collar chain model and a fuse controller."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, ReadOnly, RisingEdge

from env.ports import reader
from env.unit_bench import wait_count
from model import bira, march
from model import records as rec

Repair = rec.Repair
CLOCK_PS = 2500
REPAIR_EN = int(os.environ.get("BIRA_REPAIR_EN", "1"))

# positions of the default MACRO_CLASS, the only ones with repair
SRAM_POSITIONS = [
    macro_id
    for macro_id in range(rec.NUM_GROUPS * rec.GROUP_MACROS)
    if rec.macro_class(*divmod(macro_id, rec.GROUP_MACROS)) == rec.MACRO_SRAM
]


def group_srams(group):
    return [macro for macro in range(rec.GROUP_MACROS) if rec.macro_class(group, macro) == rec.MACRO_SRAM]


def start_word(group, run=0, repair_enable=1, column_bits=2, address_bits=12):
    test = march.MarchTest(
        first_macro=0,
        last_macro=rec.GROUP_MACROS - 1,
        address_bits=address_bits,
        column_bits=column_bits,
        repair_enable=bool(repair_enable),
    )
    return rec.START_LAYOUT.pack(desc=test.desc(group), run=run)


def fail_entry(kind, macro=0, address=0, bits=0, run_passed=0, run_failed=0, uncovered=0, search=0):
    return rec.FAIL_LAYOUT.pack(kind=kind, run_passed=run_passed, run_failed=run_failed, macro=macro,
                                address=address, bits=bits, uncovered=uncovered, search=search)


def fuse_word(macro_id, repair, reserved_high=0):
    word = repair.copy()
    word.macro = macro_id
    return word.pack(reserved_high=reserved_high)


class Bench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.fuse_words = []
        self.fuse_done = False
        self.fuse_gap = 0.3
        self.fuse_accepted = []
        self.fail_queues = {engine: [] for engine in range(rec.NUM_ENGINES)}
        self.fail_taken = {engine: [] for engine in range(rec.NUM_ENGINES)}
        self.responses = {engine: [] for engine in range(rec.NUM_ENGINES)}
        self.response_events = {engine: Event() for engine in range(rec.NUM_ENGINES)}
        self.start_queue = []
        self.chain = [0] * rec.NUM_GROUPS
        self.strobes = [0] * rec.NUM_GROUPS
        self.last_strobe = [None] * rec.NUM_GROUPS
        self.active = [0] * rec.NUM_GROUPS
        self.updates = [[] for _ in range(rec.NUM_GROUPS)]
        self.errors = []
        self.fault_events = []
        self.program_ready_probability = 0.5
        self.programs = []
        self.fuse_program_enable = 0
        self.watchdog_cycle = None
        self.reset_request = 0
        self.reset_low = False
        self.check_idle = False
        self.release_cycle = None
        self.fuse_index = 0

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_PS, unit="ps").start())
        dut.i_rst_n.value = 0
        dut.i_config.value = 0
        dut.i_start_valid.value = 0
        dut.i_start.value = 0
        dut.i_fail_valid.value = 0
        dut.i_fail.value = 0
        dut.i_fuse_valid.value = 0
        dut.i_fuse_data.value = 0
        dut.i_fuse_done.value = 0
        dut.i_boot_watchdog_expired.value = 0
        dut.i_fuse_prog_ready.value = 0
        for _ in range(5):
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            self.check_idle_in_reset()
        await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        cocotb.start_soon(self.run())

    def check_idle_in_reset(self):
        dut = self.dut
        if int(dut.o_fuse_ready.value) or int(dut.o_rep_shift.value) or int(dut.o_fuse_prog_valid.value):
            self.errors.append("port active during reset")

    async def run(self):
        dut = self.dut
        fuse_valid = False
        current = {engine: None for engine in range(rec.NUM_ENGINES)}
        next_start = 0
        driven = {}
        configs = {}
        outputs = ("o_fail_ready", "o_fault_events", "o_fuse_prog_data", "o_fuse_prog_valid", "o_fuse_ready", "o_rep_data",
                   "o_rep_shift", "o_rep_update", "o_repair", "o_repair_ready", "o_repair_valid")
        port = {name: reader(getattr(dut, name)) for name in outputs}

        def drive(handle, value):
            if driven.get(handle) != value:
                handle.value = value
                driven[handle] = value

        while True:
            await RisingEdge(dut.i_clk)
            self.cycle += 1
            cycle = self.cycle

            # reset in mid-run: the fuse controller starts over with it
            self.check_idle = self.reset_low
            if self.reset_request:
                dut.i_rst_n.value = 0
                self.reset_low = True
                self.reset_request -= 1
                fuse_valid = False
                self.fuse_index = 0
                current = {engine: None for engine in range(rec.NUM_ENGINES)}
                # only a reset cuts a chain shift short; the next one starts over
                self.strobes = [0] * rec.NUM_GROUPS
            elif self.reset_low:
                dut.i_rst_n.value = 1
                self.reset_low = False
                self.release_cycle = cycle

            # fuse controller: hold a word until it is taken
            if not fuse_valid and self.fuse_index < len(self.fuse_words) and self.rng.random() >= self.fuse_gap:
                fuse_valid = True
            drive(dut.i_fuse_valid, int(fuse_valid))
            if fuse_valid:
                drive(dut.i_fuse_data, self.fuse_words[self.fuse_index])
            drive(dut.i_fuse_done, int(self.fuse_done and self.fuse_index >= len(self.fuse_words) and not self.reset_low))
            drive(dut.i_boot_watchdog_expired, int(self.watchdog_cycle is not None and cycle >= self.watchdog_cycle))
            if self.fuse_program_enable not in configs:
                configs[self.fuse_program_enable] = rec.CONFIG_LAYOUT.pack(fuse_program_enable=self.fuse_program_enable)
            drive(dut.i_config, configs[self.fuse_program_enable])

            # starts
            start_valid = 0
            if self.start_queue and cycle >= next_start:
                engine, word = self.start_queue.pop(0)
                dut.i_start.value = word
                start_valid = 1 << engine
                next_start = cycle + 2
            drive(dut.i_start_valid, start_valid)

            # fail streams, each entry held until taken
            valid = 0
            bus = 0
            for engine in range(rec.NUM_ENGINES):
                if current[engine] is None and self.fail_queues[engine]:
                    current[engine] = self.fail_queues[engine].pop(0)
                if current[engine] is not None:
                    valid |= 1 << engine
                    bus |= current[engine] << (engine * rec.FAIL_W)
            drive(dut.i_fail_valid, valid)
            drive(dut.i_fail, bus)
            program_ready = int(self.rng.random() < self.program_ready_probability)
            drive(dut.i_fuse_prog_ready, program_ready)

            await ReadOnly()

            # fuse handshake
            if self.check_idle and (
                port["o_fuse_ready"]()
                or port["o_rep_shift"]()
                or port["o_rep_update"]()
                or port["o_fail_ready"]()
                or port["o_repair_valid"]()
                or port["o_repair_ready"]()
                or port["o_fuse_prog_valid"]()
            ):
                self.errors.append(f"cycle {cycle}: output active in reset")
            if fuse_valid and port["o_fuse_ready"]():
                self.fuse_accepted.append((cycle, self.fuse_words[self.fuse_index]))
                self.fuse_index += 1
                fuse_valid = False

            # fail handshakes
            ready = port["o_fail_ready"]()
            for engine in range(rec.NUM_ENGINES):
                if current[engine] is not None and (ready >> engine) & 1:
                    self.fail_taken[engine].append((cycle, current[engine]))
                    current[engine] = None

            # responses
            response_valid = port["o_repair_valid"]()
            if response_valid:
                bus = port["o_repair"]()
                for engine in range(rec.NUM_ENGINES):
                    if (response_valid >> engine) & 1:
                        payload = (bus >> (engine * rec.REPAIR_RESPONSE_W)) & ((1 << rec.REPAIR_RESPONSE_W) - 1)
                        response = rec.REPAIR_RESPONSE_LAYOUT.unpack(payload)
                        self.responses[engine].append({"cycle": cycle, **response})
                        self.response_events[engine].set()

            # collar chains
            shift = port["o_rep_shift"]()
            update = port["o_rep_update"]()
            if shift or update:
                data = port["o_rep_data"]()
                for group in range(rec.NUM_GROUPS):
                    if (shift >> group) & 1:
                        bit = (data >> group) & 1
                        self.chain[group] = (self.chain[group] >> 1) | (bit << (bira.CHAIN_BITS - 1))
                        if self.strobes[group] and self.last_strobe[group] != cycle - 1:
                            self.errors.append(f"cycle {cycle}: chain {group} shift interrupted")
                        self.strobes[group] += 1
                        self.last_strobe[group] = cycle
                    if (update >> group) & 1:
                        if self.strobes[group] != bira.CHAIN_BITS or self.last_strobe[group] != cycle - 1:
                            self.errors.append(f"cycle {cycle}: chain {group} update after {self.strobes[group]} strobes")
                        self.active[group] = self.chain[group]
                        self.updates[group].append(cycle)
                        self.strobes[group] = 0

            # program requests
            if port["o_fuse_prog_valid"]() and program_ready:
                self.programs.append((cycle, port["o_fuse_prog_data"]()))

            events = port["o_fault_events"]()
            if events:
                self.fault_events.append((cycle, events))

    # helpers
    def collar_words(self, group):
        return bira.chain_words(self.active[group])

    async def wait_for(self, condition, limit=100_000, what="condition"):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.i_clk)
        raise AssertionError(f"timeout waiting for {what}")

    async def load_fuses(self, words, watchdog_cycle=None):
        self.fuse_words = list(words)
        self.fuse_done = True
        self.watchdog_cycle = watchdog_cycle
        await self.wait_for(lambda: int(self.dut.o_repair_ready.value), what="repair ready")

    def start(self, engine, word):
        self.start_queue.append((engine, word))

    async def wait_response(self, engine, count, limit, what):
        """Returns at the clock edge after the engine's count-th response."""
        await wait_count(self.dut.i_clk, self.response_events[engine], self.responses[engine], count,
                         limit * CLOCK_PS, f"timeout waiting for {what}")

    async def run_test(self, engine, group, macros, run=0, column_bits=2, repair_enable=1, limit=100_000,
                       aborted=False, parity_error=False, marks=None, uncovered_end=False, ended=True):
        """Sends one run as a march engine would: the failing reads of each
        macro, a macro end, then the run end. macros maps macro to a list of
        (address, bits), and marks maps a macro to the uncovered and search
        bits of its fail words. An aborted run or one with a parity error does
        not pass, and only failing reads, a parity error or an uncovered run
        end fail it. A macro that is not ended gets no macro end, as the macro
        a test stopped on with cause 16. Returns the macro end and run end
        responses."""
        marks = marks or {}
        self.start(engine, start_word(group, run, repair_enable, column_bits))
        await self.wait_for(lambda: not self.start_queue, what="start")
        await RisingEdge(self.dut.i_clk)
        answers = {}
        any_fail = False
        for macro in sorted(macros):
            for address, bits in macros[macro]:
                self.fail_queues[engine].append(fail_entry(rec.FAIL_WORD, macro, address, bits, **marks.get(macro, {})))
                any_fail = True
            if not ended and macro == max(macros):
                break
            before = len(self.responses[engine])
            self.fail_queues[engine].append(fail_entry(rec.FAIL_MACRO_END, macro))
            await self.wait_response(engine, before + 1, limit, f"engine {engine} macro {macro} end")
            answers[macro] = self.responses[engine][-1]
        before = len(self.responses[engine])
        failed = any_fail or parity_error or uncovered_end
        passed = not (failed or aborted)
        self.fail_queues[engine].append(fail_entry(rec.FAIL_RUN_END, run_passed=int(passed), run_failed=int(failed),
                                                   uncovered=int(uncovered_end)))
        await self.wait_response(engine, before + 1, 2 * limit, f"engine {engine} run end")
        return answers, self.responses[engine][-1]


def random_repair(rng, rows=None, columns=None):
    repair = Repair.empty()
    rows = rng.randint(0, rec.SPARE_ROWS) if rows is None else rows
    columns = rng.randint(0, rec.SPARE_COLUMNS) if columns is None else columns
    for slot in rng.sample(range(rec.SPARE_ROWS), rows):
        repair.rows[slot] = rng.randrange(1 << 10)
    for slot in rng.sample(range(rec.SPARE_COLUMNS), columns):
        repair.columns[slot] = rng.randrange(rec.MEM_DATA_WIDTH)
    return repair


def random_fault_words(rng, column_bits, existing):
    """Failing reads of one macro: scattered cells, a failing row or a failing
    column now and then, visited in address order and repeated as a march
    would read them in several elements. Half of the sets draw from few rows
    and bits, so that several allocations fit and the order decides."""
    cells = set()
    narrow = rng.random() < 0.5
    rows = rng.sample(range(16), 5) if narrow else list(range(16))
    bits = rng.sample(range(rec.MEM_DATA_WIDTH), 4) if narrow else list(range(rec.MEM_DATA_WIDTH))
    for _ in range(rng.randint(1, 7)):
        cells.add((rng.choice(rows), rng.choice(bits)))
    if not narrow and rng.random() < 0.3:
        row = rng.randrange(16)
        for bit in rng.sample(range(rec.MEM_DATA_WIDTH), rng.randint(5, 20)):
            cells.add((row, bit))
    if not narrow and rng.random() < 0.3:
        bit = rng.randrange(rec.MEM_DATA_WIDTH)
        for row in rng.sample(range(16), rng.randint(3, 8)):
            cells.add((row, bit))
    if existing.columns[0] is not None and rng.random() < 0.5:
        cells.add((rng.randrange(16), existing.columns[0]))
    words = {}
    for row, bit in cells:
        address = (row << column_bits) | rng.randrange(1 << column_bits)
        words[address] = words.get(address, 0) | (1 << bit)
    ordered = sorted(words.items())
    if rng.random() < 0.5:
        rng.shuffle(ordered)
    passes = rng.randint(1, 3)
    return ordered * passes


def draw_faults(rng, ram, group, column_bits):
    """Failing reads for one to four macros of a group, each set redrawn until
    it fits the CAM, with the model's result per macro."""
    macros = {}
    expected = {}
    for macro in sorted(rng.sample(group_srams(group), rng.randint(1, 4))):
        existing = ram.get(group * rec.GROUP_MACROS + macro, Repair.empty())
        for _ in range(20):
            fault_words = random_fault_words(rng, column_bits, existing)
            result = bira.analyse(existing, fault_words, column_bits)
            if not result.overflow:
                break
        else:
            continue
        macros[macro] = fault_words
        expected[macro] = result
    return macros, expected


async def new_bench(dut, seed=1):
    bench = Bench(dut, seed=seed)
    await bench.reset()
    return bench


def assert_clean(bench):
    assert not bench.errors, bench.errors[:5]


def expected_run_outcome(analyses, uncovered):
    """The model's run outcome, 3 in place of none after a failure that repair does not cover."""
    outcome, new_repair = bira.run_outcome(analyses)
    if outcome == rec.REPAIR_NONE and uncovered:
        outcome = rec.REPAIR_DISABLED
    return outcome, new_repair


def check_run(bench, label, group, expected, answers, run_end, ram, outcomes):
    """Macro end and run end answers against the model results, then the
    collar words once a new repair was shifted in. ram takes the new repairs."""
    for macro, result in expected.items():
        answer = answers[macro]
        new = result.outcome == rec.REPAIR_REPAIRED
        assert answer["outcome"] == result.outcome, (
            f"{label} group {group} macro {macro}: outcome {answer['outcome']}, model {result.outcome}"
        )
        assert answer["new_repair"] == int(new)
        assert answer["cam_overflow"] == 0
        outcomes[result.outcome] = outcomes.get(result.outcome, 0) + 1
        if new:
            ram[group * rec.GROUP_MACROS + macro] = result.repair
    expected_outcome, any_new = bira.run_outcome(expected.values())
    assert run_end["outcome"] == expected_outcome, f"{label}: run end {run_end}"
    assert run_end["new_repair"] == int(any_new)
    if any_new:
        collar = bench.collar_words(group)
        for macro in range(rec.GROUP_MACROS):
            model = ram.get(group * rec.GROUP_MACROS + macro, Repair.empty()).encode()
            assert collar[macro] == model, (
                f"{label} group {group} macro {macro}: collar {Repair.unpack(collar[macro])}, "
                f"model {Repair.unpack(model)}"
            )


if REPAIR_EN:

    @cocotb.test()
    async def fuse_load_and_boot_shift(dut):
        """Good and corrupt fuse words and several words for one macro, then every chain shifted
        with the stored words."""
        bench = await new_bench(dut, seed=11)
        rng = bench.rng
        free = list(SRAM_POSITIONS)
        rng.shuffle(free)
        stored = {}
        single = []
        sequences = []
        corrupt = 0

        # good words
        for _ in range(40):
            macro_id = free.pop()
            repair = random_repair(rng)
            single.append(fuse_word(macro_id, repair))
            stored[macro_id] = repair.encode()

        # a bad CRC, reserved bits, a spare column past the data width
        for _ in range(5):
            word = fuse_word(free.pop(), random_repair(rng, 1, 1))
            single.append(word ^ (1 << rng.choice([rng.randrange(96), 96 + rng.randrange(32)])))
        for _ in range(2):
            single.append(fuse_word(free.pop(), random_repair(rng, 1, 1), reserved_high=1 << rng.randrange(24)))
        for _ in range(2):
            word = random_repair(rng, 1, 1)
            word.macro = free.pop()
            single.append(word.pack(reserved_low=rng.randint(1, 3)))
        for _ in range(3):
            repair = random_repair(rng, 1, 2)
            repair.columns[rng.choice([s for s, c in enumerate(repair.columns) if c is not None])] = rng.randrange(
                rec.MEM_DATA_WIDTH, 256
            )
            single.append(fuse_word(free.pop(), repair))
        corrupt += 12

        # a later word that keeps every spare of the earlier one replaces it
        for _ in range(3):
            macro_id = free.pop()
            earlier = random_repair(rng, 1, 2)
            later = earlier.copy()
            later.rows[later.rows.index(None)] = rng.randrange(1 << 10)
            later.columns[later.columns.index(None)] = rng.randrange(rec.MEM_DATA_WIDTH)
            sequences.append([fuse_word(macro_id, earlier), fuse_word(macro_id, later)])
            stored[macro_id] = later.encode()

        # one that moves or drops a spare clears the macro, and a third word is loaded
        for third in (False, False, True):
            macro_id = free.pop()
            earlier = random_repair(rng, 2, 2)
            later = earlier.copy()
            slot = rng.choice([s for s, c in enumerate(later.columns) if c is not None])
            if rng.random() < 0.5:
                later.columns[slot] = None
            else:
                later.columns[slot] = (later.columns[slot] + 1) % rec.MEM_DATA_WIDTH
            words = [fuse_word(macro_id, earlier), fuse_word(macro_id, later)]
            corrupt += 1
            stored[macro_id] = 0
            if third:
                last = random_repair(rng, 1, 1)
                words.append(fuse_word(macro_id, last))
                stored[macro_id] = last.encode()
            sequences.append(words)

        # a corrupt later word leaves the earlier one
        macro_id = free.pop()
        earlier = random_repair(rng, 1, 1)
        sequences.append([fuse_word(macro_id, earlier), fuse_word(macro_id, Repair.empty(), reserved_high=1)])
        stored[macro_id] = earlier.encode()
        corrupt += 1

        # words of one macro keep their order
        words = list(single)
        rng.shuffle(words)
        for sequence in sequences:
            places = sorted(rng.sample(range(len(words) + len(sequence)), len(sequence)))
            for place, word in zip(places, sequence):
                words.insert(place, word)

        # the cases above are what the model must make of these words
        load = bira.load_fuses(words)
        assert load.corrupt == corrupt
        assert {macro: load.chain_word(macro) for macro in stored} == stored

        assert int(dut.o_fuse_load_done.value) == 0
        await bench.load_fuses(words)

        assert len(bench.fuse_accepted) == len(words)
        assert int(dut.o_fuse_bad_count.value) == load.corrupt
        crc_events = [c for c, e in bench.fault_events if (e >> rec.FAULT_FUSE_CRC) & 1]
        assert len(crc_events) == load.corrupt
        assert not [c for c, e in bench.fault_events if (e >> rec.FAULT_PARITY) & 1]
        assert int(dut.o_fuse_load_done.value) == 1
        assert int(dut.o_fuse_ready.value) == 0
        for group in range(rec.NUM_GROUPS):
            assert len(bench.updates[group]) == 1, f"group {group}: {len(bench.updates[group])} updates"
            expected = [load.chain_word(group * rec.GROUP_MACROS + macro) for macro in range(rec.GROUP_MACROS)]
            assert bench.collar_words(group) == expected, f"group {group}: chain content differs"
        assert_clean(bench)

    @cocotb.test()
    async def fuse_words_one_at_a_time(dut):
        """o_fuse_ready is low for 6 cycles after a stored word and 2 after a dropped one."""
        bench = await new_bench(dut, seed=13)
        bench.fuse_gap = 0.0
        good = [fuse_word(macro_id, random_repair(bench.rng, 1, 1)) for macro_id in range(4)]
        bad = [word ^ (1 << 100) for word in (fuse_word(macro_id, random_repair(bench.rng, 1, 1)) for macro_id in (8, 9))]
        words = [good[0], good[1], bad[0], good[2], bad[1], bad[0], good[3]]
        await bench.load_fuses(words)
        load = bira.load_fuses(words)
        cycles = [cycle for cycle, _ in bench.fuse_accepted]
        gaps = [later - earlier for earlier, later in zip(cycles, cycles[1:])]
        expected = [3 if position in load.reasons else 7 for position in range(len(words) - 1)]
        assert gaps == expected, f"cycles between words {gaps}, expected {expected}"
        assert int(dut.o_fuse_bad_count.value) == load.corrupt == 3
        assert_clean(bench)

    @cocotb.test()
    async def reset_during_boot_shift(dut):
        """A reset in mid chain shift; the load and the shift start over after it."""
        bench = await new_bench(dut, seed=20)
        bench.fuse_gap = 0.0
        words = {m: random_repair(bench.rng) for m in bench.rng.sample(SRAM_POSITIONS, 20)}
        bench.fuse_words = [fuse_word(m, r) for m, r in words.items()]
        bench.fuse_done = True
        await bench.wait_for(lambda: bench.strobes[3] > 500, what="boot shift")
        bench.reset_request = 3
        await bench.wait_for(lambda: bench.release_cycle is not None and not bench.reset_low, what="reset")
        await bench.wait_for(lambda: int(dut.o_repair_ready.value), what="repair ready")
        first = [cycle for cycle, _ in bench.fuse_accepted if cycle >= bench.release_cycle]
        # the word is offered in the first cycle after reset and taken as
        # soon as the registered ready rises, one cycle later
        assert first and first[0] == bench.release_cycle + 1, "first fuse word after reset taken late"
        for group in range(rec.NUM_GROUPS):
            assert len(bench.updates[group]) == 1
            expected = [words.get(group * rec.GROUP_MACROS + m, Repair.empty()).encode() for m in range(rec.GROUP_MACROS)]
            assert bench.collar_words(group) == expected, f"group {group}"
        assert_clean(bench)

    @cocotb.test()
    async def boot_watchdog_ends_load(dut):
        """A watchdog expiry refuses the remaining words and the chains still load."""
        bench = await new_bench(dut, seed=12)
        bench.fuse_gap = 0.0
        words = [fuse_word(macro_id, random_repair(bench.rng, 1, 2)) for macro_id in SRAM_POSITIONS[:30]]
        bench.fuse_done = False
        bench.fuse_words = words
        await bench.wait_for(lambda: len(bench.fuse_accepted) >= 10, what="ten words")
        bench.watchdog_cycle = bench.cycle + 1
        await bench.wait_for(lambda: int(dut.o_repair_ready.value), what="repair ready")
        taken = len(bench.fuse_accepted)
        assert taken < len(words)
        for _ in range(20):
            await RisingEdge(dut.i_clk)
        assert len(bench.fuse_accepted) == taken, "word taken after the watchdog expiry"
        expected = {
            m: Repair.unpack(w & ((1 << rec.REPAIR_W) - 1)).encode() for m, w in zip(SRAM_POSITIONS, words[:taken])
        }
        assert bench.collar_words(0) == [expected.get(m, 0) for m in range(16)]
        assert bench.collar_words(1) == [expected.get(16 + m, 0) for m in range(16)]
        assert_clean(bench)

    @cocotb.test()
    async def allocation_against_model(dut):
        """Random fault sets without CAM overflow, against the exhaustive allocator. The trials
        run eight at a time on distinct engines and groups, so that their chain shifts overlap."""
        bench = await new_bench(dut, seed=int(os.environ.get("BIRA_SEED", "5")))
        rng = bench.rng
        ram = {}
        words = []
        for macro_id in SRAM_POSITIONS:
            if rng.random() < 0.6:
                repair = random_repair(rng)
                words.append(fuse_word(macro_id, repair))
                ram[macro_id] = repair
        await bench.load_fuses(words)

        trials = 40
        checked = 0
        outcomes = {}
        for first in range(0, trials, rec.NUM_ENGINES):
            count = min(rec.NUM_ENGINES, trials - first)
            plans = []
            for engine, group in zip(rng.sample(range(rec.NUM_ENGINES), count), rng.sample(range(rec.NUM_GROUPS), count)):
                column_bits = rng.randint(0, 4)
                macros, expected = draw_faults(rng, ram, group, column_bits)
                plans.append((engine, group, column_bits, macros, expected))
            runs = [
                cocotb.start_soon(bench.run_test(engine, group, macros, column_bits=column_bits))
                for engine, group, column_bits, macros, _ in plans
            ]
            for trial, ((_, group, _, _, expected), run) in enumerate(zip(plans, runs), first):
                answers, run_end = await run
                check_run(bench, f"trial {trial}", group, expected, answers, run_end, ram, outcomes)
                checked += len(expected)
        dut._log.info("%d macros checked, outcomes %s", checked, outcomes)
        assert outcomes.get(rec.REPAIR_REPAIRED, 0) >= 10 and outcomes.get(rec.REPAIR_UNREPAIRABLE, 0) >= 1
        assert_clean(bench)

    @cocotb.test()
    async def engines_share_the_repair_ram(dut):
        """Eight engines take their first failing read in the same cycle, so
        their repair word loads meet at the repair RAM and all but one wait for
        the port. Every engine still answers as the model does."""
        bench = await new_bench(dut, seed=21)
        rng = bench.rng
        groups = rng.sample(range(rec.NUM_GROUPS), rec.NUM_ENGINES)
        ram = {}
        words = []
        for group in groups:
            for macro in rng.sample(group_srams(group), 6):
                repair = random_repair(rng)
                words.append(fuse_word(group * rec.GROUP_MACROS + macro, repair))
                ram[group * rec.GROUP_MACROS + macro] = repair
        await bench.load_fuses(words)

        plans = []
        for engine, group in enumerate(groups):
            column_bits = rng.randint(0, 4)
            macros, expected = draw_faults(rng, ram, group, column_bits)
            assert macros and macros[min(macros)], f"engine {engine}: no failing read to start with"
            plans.append((engine, group, column_bits, macros, expected))
        # An engine that stalls at the repair RAM port never answers, and the
        # cycle limit of its macro end fails the test.
        runs = [
            cocotb.start_soon(bench.run_test(engine, group, macros, column_bits=column_bits, limit=20_000))
            for engine, group, column_bits, macros, _ in plans
        ]
        results = [await run for run in runs]

        first_taken = {bench.fail_taken[engine][0][0] for engine in range(rec.NUM_ENGINES)}
        assert len(first_taken) == 1, f"first failing reads taken in cycles {sorted(first_taken)}"
        outcomes = {}
        for (engine, group, _, _, expected), (answers, run_end) in zip(plans, results):
            check_run(bench, f"engine {engine}", group, expected, answers, run_end, ram, outcomes)
        dut._log.info("outcomes %s", outcomes)
        assert outcomes.get(rec.REPAIR_REPAIRED, 0) >= 4
        assert_clean(bench)

    @cocotb.test()
    async def overflow_on_fuse_repaired_macro(dut):
        """A CAM overflow on a macro repaired by fuse leaves its word unchanged."""
        bench = await new_bench(dut, seed=13)
        group, engine = 6, 3
        fused = Repair(rows=[40, None], columns=[None, 7, None, None])
        await bench.load_fuses([fuse_word(group * rec.GROUP_MACROS + 2, fused)])
        assert bench.collar_words(group)[2] == fused.encode()

        column_bits = 1
        # nine distinct cells, three rows of three bits, no bit twice
        overflow_words = [((row << column_bits), (1 << (10 + 3 * row)) | (1 << (11 + 3 * row)) | (1 << (12 + 3 * row)))
                          for row in range(3)]
        overflow_words.append(((3 << column_bits), 1 << 50))
        result = bira.analyse(fused, overflow_words, column_bits)
        assert result.overflow and result.outcome == rec.REPAIR_UNREPAIRABLE
        other = [((5 << column_bits) | 1, 1 << 99)]
        other_result = bira.analyse(Repair.empty(), other, column_bits)
        assert other_result.outcome == rec.REPAIR_REPAIRED

        answers, run_end = await bench.run_test(engine, group, {2: overflow_words, 9: other}, column_bits=column_bits)
        assert answers[2]["outcome"] == rec.REPAIR_UNREPAIRABLE and answers[2]["cam_overflow"] == 1
        assert answers[9]["outcome"] == rec.REPAIR_REPAIRED
        assert run_end == {**run_end, "outcome": rec.REPAIR_UNREPAIRABLE, "cam_overflow": 1, "new_repair": 1}
        collar = bench.collar_words(group)
        assert collar[2] == fused.encode(), "overflowed macro lost its fuse repair"
        assert collar[9] == other_result.repair.encode()
        assert_clean(bench)

    @cocotb.test()
    async def enumeration_order(dut):
        """Cases where the enumeration order and the row list order decide."""
        bench = await new_bench(dut, seed=18)
        group, engine, column_bits = 10, 1, 0
        p_bit, q_bit = 30, 31
        # two free rows and one free column: pairs are tried in lexicographic
        # order, so rows 0 and 3 of the list win over rows 1 and 2
        pair_case = Repair(rows=[None, None], columns=[100, 101, None, 102])
        pair_words = [(20, 1 << p_bit), (21, 1 << q_bit), (22, 1 << q_bit), (23, 1 << p_bit)]
        # one free row and two free columns: the must-repair column deletes
        # the first entry, so row 7 leads the list and is taken
        order_case = Repair(rows=[None, 500], columns=[None, 110, 111, None])
        order_words = [(5, 1 << 1), (7, 1 << 2), (5, 1 << 3), (9, 1 << 1)]
        # one free row, one free column: the first row that fits is taken
        single_case = Repair(rows=[600, None], columns=[120, None, 121, 122])
        single_words = [(40, 1 << 9), (41, 1 << 8)]
        cases = {4: (pair_case, pair_words), 5: (order_case, order_words), 6: (single_case, single_words)}
        await bench.load_fuses([fuse_word(group * rec.GROUP_MACROS + m, r) for m, (r, _) in cases.items()])
        expected = {
            4: Repair(rows=[20, 23], columns=[100, 101, q_bit, 102]),
            5: Repair(rows=[7, 500], columns=[1, 110, 111, 3]),
            6: Repair(rows=[600, 40], columns=[120, 8, 121, 122]),
        }
        for macro, (existing, words) in cases.items():
            result = bira.analyse(existing, words, column_bits)
            assert result.repair == expected[macro], f"model disagrees on macro {macro}: {result.repair}"
        answers, run_end = await bench.run_test(
            engine, group, {m: w for m, (_, w) in cases.items()}, column_bits=column_bits
        )
        assert all(answer["outcome"] == rec.REPAIR_REPAIRED for answer in answers.values())
        collar = bench.collar_words(group)
        for macro, repair in expected.items():
            assert collar[macro] == repair.encode(), f"macro {macro}: {Repair.unpack(collar[macro])}"
        assert_clean(bench)

    @cocotb.test()
    async def corrupt_stored_word(dut):
        """A repair RAM word with a bad CRC raises the parity fault and reads as no repair."""
        bench = await new_bench(dut, seed=19)
        group = 2
        kept = Repair(rows=[33, None], columns=[None, None, 12, None])
        hit = Repair(rows=[None, 70], columns=[5, None, None, None])
        await bench.load_fuses(
            [fuse_word(group * rec.GROUP_MACROS + 4, kept), fuse_word(group * rec.GROUP_MACROS + 5, hit)]
        )
        assert bench.collar_words(group)[5] == hit.encode()
        ram = dut.g_repair.u_repair_ram.g_array.mem_r
        index = group * rec.GROUP_MACROS + 5
        ram[index].value = int(ram[index].value) ^ (1 << 40)
        faults = {6: [((3 << 2), 1 << 60)]}
        _, run_end = await bench.run_test(0, group, faults)
        assert run_end["new_repair"] == 1
        collar = bench.collar_words(group)
        assert collar[5] == 0 and collar[4] == kept.encode()
        assert collar[6] == bira.analyse(Repair.empty(), faults[6], 2).repair.encode()
        parity = [c for c, e in bench.fault_events if (e >> rec.FAULT_PARITY) & 1]
        assert len(parity) == 1, bench.fault_events
        assert_clean(bench)

    async def repaired_run(bench, engine, group, program_enable, second_run_fails=False):
        bench.fuse_program_enable = program_enable
        column_bits = 2
        faults = {
            3: [((7 << column_bits), 1 << 20)],
            11: [((1 << column_bits) | 2, (1 << 5) | (1 << 6) | (1 << 7) | (1 << 8) | (1 << 9))],
        }
        answers, run_end = await bench.run_test(engine, group, faults, run=0, column_bits=column_bits)
        assert run_end["new_repair"] == 1 and run_end["outcome"] == rec.REPAIR_REPAIRED
        for _ in range(50):
            await RisingEdge(bench.dut.i_clk)
        assert not bench.programs, "program request before the verifying run"
        second = {3: [((9 << column_bits), 1 << 77)]} if second_run_fails else {}
        _, run_end = await bench.run_test(engine, group, second, run=1, column_bits=column_bits)
        assert run_end["outcome"] == rec.REPAIR_REPAIRED
        expected = {}
        for macro, words in faults.items():
            expected[group * rec.GROUP_MACROS + macro] = bira.analyse(Repair.empty(), words, column_bits).repair
        return expected

    @cocotb.test()
    async def fuse_program_after_second_run(dut):
        """Program requests only after a passing second run, with the full word."""
        bench = await new_bench(dut, seed=14)
        await bench.load_fuses([])
        group, engine = 4, 5
        expected = await repaired_run(bench, engine, group, program_enable=1)
        await bench.wait_for(lambda: len(bench.programs) >= 2, what="program requests")
        for _ in range(100):
            await RisingEdge(dut.i_clk)
        assert len(bench.programs) == 2
        for (_, word), macro_id in zip(bench.programs, sorted(expected)):
            assert rec.REPAIR_LAYOUT.get(word, "macro") == macro_id
            assert rec.repair_crc_ok(word), "program word CRC"
            assert word & ((1 << rec.REPAIR_W) - 1) == expected[macro_id].encode()
            fields = rec.REPAIR_LAYOUT.unpack(word)
            assert fields["reserved_low"] == 0 and fields["reserved_high"] == 0

        # a failing second run discards the requests
        bench.programs.clear()
        await repaired_run(bench, engine, 7, program_enable=1, second_run_fails=True)
        # programming disabled
        await repaired_run(bench, 2, 8, program_enable=0)
        # a first run that is never verified, then a new test on the engine
        bench.fuse_program_enable = 1
        faults = {0: [((3 << 2), 1 << 1)]}
        await bench.run_test(6, 9, faults, run=0)
        await bench.run_test(6, 9, {}, run=0)
        for _ in range(200):
            await RisingEdge(dut.i_clk)
        assert not bench.programs, f"unexpected program requests {bench.programs}"
        assert_clean(bench)

    @cocotb.test()
    async def newer_repair_of_waiting_request(dut):
        """A released request that has not reached the port yet never carries a newer repair of its
        macro that failed its own verifying run."""
        bench = await new_bench(dut, seed=22)
        await bench.load_fuses([])
        group, engine, column_bits = 5, 2, 2
        first, second = group * rec.GROUP_MACROS + 3, group * rec.GROUP_MACROS + 11

        # the port stays busy, so only the lower macro's request is picked
        bench.program_ready_probability = 0.0
        expected = await repaired_run(bench, engine, group, program_enable=1)
        for _ in range(50):
            await RisingEdge(dut.i_clk)
        assert int(dut.o_fuse_prog_valid.value) == 1
        assert rec.REPAIR_LAYOUT.get(int(dut.o_fuse_prog_data.value), "macro") == first

        # a new test repairs the waiting macro again and fails its verifying run
        newer_faults = [((11 << column_bits) | 1, 1 << 90)]
        newer = bira.analyse(expected[second], newer_faults, column_bits)
        assert newer.outcome == rec.REPAIR_REPAIRED and newer.repair.encode() != expected[second].encode()
        answers, run_end = await bench.run_test(engine, group, {11: newer_faults}, run=0, column_bits=column_bits)
        assert answers[11]["outcome"] == rec.REPAIR_REPAIRED and run_end["new_repair"] == 1
        assert bench.collar_words(group)[11] == newer.repair.encode()
        _, run_end = await bench.run_test(engine, group, {0: [((2 << column_bits), 1 << 4)]}, run=1,
                                          column_bits=column_bits)
        assert run_end["outcome"] == rec.REPAIR_REPAIRED

        # every request sent holds a repair that passed its verifying run
        bench.program_ready_probability = 1.0
        await bench.wait_for(lambda: bench.programs, what="first program request")
        for _ in range(200):
            await RisingEdge(dut.i_clk)
        sent = {}
        for _, word in bench.programs:
            macro_id = rec.REPAIR_LAYOUT.get(word, "macro")
            assert macro_id not in sent, f"macro {macro_id} requested twice"
            assert rec.repair_crc_ok(word), "program word CRC"
            sent[macro_id] = word & ((1 << rec.REPAIR_W) - 1)
        assert sent.get(first) == expected[first].encode()
        assert sent.keys() <= {first, second}
        if second in sent:
            assert sent[second] == expected[second].encode(), (
                f"macro {second}: unverified repair {Repair.unpack(sent[second])} requested")
        assert_clean(bench)

    @cocotb.test()
    async def repair_not_enabled(dut):
        """A test without repair gets none or disabled answers and no chain shift."""
        bench = await new_bench(dut, seed=15)
        await bench.load_fuses([])
        updates = [len(u) for u in bench.updates]
        answers, run_end = await bench.run_test(1, 3, {0: [(5, 1 << 3)], 1: []}, repair_enable=0)
        assert answers[0]["outcome"] == rec.REPAIR_DISABLED and answers[1]["outcome"] == rec.REPAIR_NONE
        assert run_end["outcome"] == rec.REPAIR_DISABLED and run_end["new_repair"] == 0
        _, run_end = await bench.run_test(1, 3, {0: []}, repair_enable=0)
        assert run_end["outcome"] == rec.REPAIR_NONE
        # an abort alone does not fail the run, a failing read or a parity error does
        _, run_end = await bench.run_test(1, 3, {0: [], 1: []}, repair_enable=0, aborted=True)
        assert run_end["outcome"] == rec.REPAIR_NONE
        _, run_end = await bench.run_test(1, 3, {0: [(9, 1 << 6)]}, repair_enable=0, aborted=True)
        assert run_end["outcome"] == rec.REPAIR_DISABLED
        _, run_end = await bench.run_test(1, 3, {0: []}, repair_enable=0, parity_error=True)
        assert run_end["outcome"] == rec.REPAIR_DISABLED
        assert [len(u) for u in bench.updates] == updates
        assert_clean(bench)

    @cocotb.test()
    async def fuse_words_for_other_classes(dut):
        """Fuse words for the register file and TCAM positions of a group are corrupt, and the
        SRAM words around them load."""
        bench = await new_bench(dut, seed=23)
        rng = bench.rng
        groups = rng.sample(range(rec.NUM_GROUPS), 3)
        words = [fuse_word(group * rec.GROUP_MACROS + macro, random_repair(rng, 1, 1))
                 for group in groups for macro in range(rec.GROUP_MACROS)]
        rng.shuffle(words)
        load = bira.load_fuses(words)
        classes = {rec.macro_class(*divmod(rec.REPAIR_LAYOUT.get(words[position], "macro"), rec.GROUP_MACROS))
                   for position in load.reasons}
        assert set(load.reasons.values()) == {bira.FUSE_CLASS}
        assert classes == {rec.MACRO_REGFILE, rec.MACRO_TCAM}

        await bench.load_fuses(words)
        assert int(dut.o_fuse_bad_count.value) == load.corrupt
        crc_events = [c for c, e in bench.fault_events if (e >> rec.FAULT_FUSE_CRC) & 1]
        assert len(crc_events) == load.corrupt
        for group in groups:
            expected = [load.chain_word(group * rec.GROUP_MACROS + macro) for macro in range(rec.GROUP_MACROS)]
            assert bench.collar_words(group) == expected, f"group {group}: chain content differs"
        assert_clean(bench)

    @cocotb.test()
    async def uncovered_fail_words(dut):
        """Fail words of register files and TCAMs, marked uncovered, reach neither the CAM nor the
        repair RAM. The run end gives outcome 3 unless an SRAM of the run was repaired or is
        unrepairable, and so does a run end marked uncovered without any fail word."""
        bench = await new_bench(dut, seed=24)
        await bench.load_fuses([])
        group, engine, column_bits = 9, 4, 2
        regfile = min(m for m in range(rec.GROUP_MACROS) if rec.macro_class(group, m) == rec.MACRO_REGFILE)
        tcam = min(m for m in range(rec.GROUP_MACROS) if rec.macro_class(group, m) == rec.MACRO_TCAM)
        search = rec.SEARCH_RESULT_LAYOUT.pack(hit=1, multi_hit=0, index=5)
        other = {
            regfile: [((3 << column_bits) | 1, 1 << 7), ((9 << column_bits), 0xF0F0)],
            tcam: [(6, search), (7, rec.SEARCH_RESULT_LAYOUT.pack(hit=0, multi_hit=1, index=0))],
        }
        marks = {regfile: {"uncovered": 1}, tcam: {"uncovered": 1, "search": 1}}
        updates = [len(u) for u in bench.updates]

        def check_other(answers):
            for macro in other:
                assert answers[macro]["new_repair"] == 0 and answers[macro]["cam_overflow"] == 0
                assert answers[macro]["outcome"] in (rec.REPAIR_NONE, rec.REPAIR_DISABLED), answers[macro]

        # uncovered words alone
        answers, run_end = await bench.run_test(engine, group, other, column_bits=column_bits, marks=marks)
        check_other(answers)
        outcome, new_repair = expected_run_outcome([], uncovered=True)
        assert run_end["outcome"] == outcome and run_end["new_repair"] == int(new_repair), run_end
        assert [len(u) for u in bench.updates] == updates, "chain shifted without a repair"

        # beside a repairable SRAM, which wins
        sram = {3: [((7 << column_bits), 1 << 20), ((8 << column_bits) | 3, 1 << 21)]}
        result = bira.analyse(Repair.empty(), sram[3], column_bits)
        assert result.outcome == rec.REPAIR_REPAIRED
        answers, run_end = await bench.run_test(engine, group, {**other, **sram}, column_bits=column_bits, marks=marks)
        check_other(answers)
        assert answers[3]["outcome"] == rec.REPAIR_REPAIRED
        outcome, new_repair = expected_run_outcome([result], uncovered=True)
        assert run_end["outcome"] == outcome and run_end["new_repair"] == int(new_repair), run_end
        collar = bench.collar_words(group)
        assert collar[3] == result.repair.encode()
        assert collar[regfile] == 0 and collar[tcam] == 0

        # beside an unrepairable SRAM: three rows of five bits, two spare rows
        bad = {5: [((row << column_bits), 0x1F << (5 * row)) for row in range(3)]}
        result = bira.analyse(Repair.empty(), bad[5], column_bits)
        assert result.outcome == rec.REPAIR_UNREPAIRABLE
        _, run_end = await bench.run_test(engine, group, {**other, **bad}, column_bits=column_bits, marks=marks)
        outcome, _ = expected_run_outcome([result], uncovered=True)
        assert run_end["outcome"] == outcome == rec.REPAIR_UNREPAIRABLE, run_end

        # an uncovered word of an SRAM position, and an unmarked read of a register file position
        _, run_end = await bench.run_test(engine, group, {6: [((2 << column_bits), 1 << 9)]}, column_bits=column_bits,
                                          marks={6: {"uncovered": 1}})
        assert run_end["outcome"] == rec.REPAIR_DISABLED and run_end["new_repair"] == 0
        _, run_end = await bench.run_test(engine, group, {regfile + 1: [((4 << column_bits), 1 << 3)]},
                                          column_bits=column_bits)
        assert run_end["outcome"] == rec.REPAIR_DISABLED and run_end["new_repair"] == 0
        collar = bench.collar_words(group)
        assert collar[6] == 0 and collar[regfile + 1] == 0

        # a run end marked uncovered, the run stopped at the TCAM without a fail word
        _, run_end = await bench.run_test(engine, group, {0: [], tcam: []}, column_bits=column_bits,
                                          uncovered_end=True, ended=False)
        outcome, _ = expected_run_outcome([bira.analyse(Repair.empty(), [], column_bits)], uncovered=True)
        assert run_end["outcome"] == outcome == rec.REPAIR_DISABLED, run_end

        # the run refused at an SRAM after failing reads there: that macro gets no analysis
        updates = [len(u) for u in bench.updates]
        refused = {0: [], 7: [((1 << column_bits), 1 << 40), ((2 << column_bits), 1 << 41)]}
        answers, run_end = await bench.run_test(engine, group, refused, column_bits=column_bits,
                                                uncovered_end=True, ended=False)
        assert 7 not in answers
        outcome, new_repair = expected_run_outcome([bira.analyse(Repair.empty(), [], column_bits)], uncovered=True)
        assert run_end["outcome"] == outcome and run_end["new_repair"] == int(new_repair), run_end
        assert [len(u) for u in bench.updates] == updates and bench.collar_words(group)[7] == 0

        # the same with repair not enabled in the test, and a clean run after it
        _, run_end = await bench.run_test(engine, group, {0: [], tcam: []}, column_bits=column_bits,
                                          repair_enable=0, uncovered_end=True, ended=False)
        assert run_end["outcome"] == rec.REPAIR_DISABLED
        _, run_end = await bench.run_test(engine, group, {0: [], tcam: []}, column_bits=column_bits)
        assert run_end["outcome"] == rec.REPAIR_NONE
        assert not [c for c, e in bench.fault_events if (e >> rec.FAULT_PARITY) & 1]
        assert_clean(bench)

    @cocotb.test()
    async def empty_answers_are_fast(dut):
        """Macro and run ends without failing reads are answered two cycles after they are taken."""
        bench = await new_bench(dut, seed=16)
        await bench.load_fuses([])
        await bench.run_test(0, 0, {0: [], 1: []})
        taken = [cycle for cycle, entry in bench.fail_taken[0]]
        answered = [response["cycle"] for response in bench.responses[0]]
        assert [a - t for t, a in zip(taken, answered)] == [2, 2, 2]
        assert_clean(bench)

else:

    @cocotb.test()
    async def repair_not_built(dut):
        """Without the repair logic every end entry is answered at once."""
        bench = await new_bench(dut, seed=17)
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        assert int(dut.o_fuse_load_done.value) == 1 and int(dut.o_repair_ready.value) == 1
        assert int(dut.o_fuse_ready.value) == 0
        bench.fuse_words = [fuse_word(1, Repair.empty())]
        bench.fuse_done = True
        answers, run_end = await bench.run_test(2, 5, {0: [(1, 1)], 1: []})
        assert answers[0]["outcome"] == rec.REPAIR_DISABLED and answers[1]["outcome"] == rec.REPAIR_NONE
        assert run_end["outcome"] == rec.REPAIR_DISABLED
        _, run_end = await bench.run_test(2, 5, {})
        assert run_end["outcome"] == rec.REPAIR_NONE
        taken = [cycle for cycle, entry in bench.fail_taken[2]]
        assert all(cycle + 1 in [r["cycle"] for r in bench.responses[2]] for cycle in taken[1:2])
        # an abort alone does not fail the run, a failing read or a parity error does
        _, run_end = await bench.run_test(2, 5, {0: []}, aborted=True)
        assert run_end["outcome"] == rec.REPAIR_NONE
        _, run_end = await bench.run_test(2, 5, {0: [(3, 1 << 2)]}, aborted=True)
        assert run_end["outcome"] == rec.REPAIR_DISABLED
        _, run_end = await bench.run_test(2, 5, {}, parity_error=True)
        assert run_end["outcome"] == rec.REPAIR_DISABLED
        # failures that repair does not cover
        answers, run_end = await bench.run_test(2, 5, {14: [(6, 1)]}, marks={14: {"uncovered": 1, "search": 1}})
        assert answers[14]["outcome"] == rec.REPAIR_DISABLED and run_end["outcome"] == rec.REPAIR_DISABLED
        _, run_end = await bench.run_test(2, 5, {0: [], 12: []}, uncovered_end=True, ended=False)
        assert run_end["outcome"] == rec.REPAIR_DISABLED
        assert not bench.fuse_accepted and not bench.programs
        assert sum(len(u) for u in bench.updates) == 0 and not bench.fault_events
        assert_clean(bench)
