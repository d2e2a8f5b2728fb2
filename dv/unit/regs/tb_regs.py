import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from env import unit_bench
from model import debug as dbg
from model import image
from model import records as rec

# register map
ID = rec.REG_ID
KEY = rec.REG_KEY
LOCK = rec.REG_LOCK
BOOT_STATUS = rec.REG_BOOT_STATUS
SESSION_STATUS = rec.REG_SESSION_STATUS
SESSION_CTRL = rec.REG_SESSION_CTRL
BUDGET = rec.REG_BUDGET
RESET_POLICY = rec.REG_RESET_POLICY
FAULT_STATUS = rec.REG_FAULT_STATUS
FAULT_CLASS0 = rec.REG_FAULT_CLASS0
FAULT_CLASS1 = rec.REG_FAULT_CLASS1
FAULT_IRQ_EN = rec.REG_FAULT_IRQ_EN
FAULT_INJECT = rec.REG_FAULT_INJECT
EVENT_STATUS = rec.REG_EVENT_STATUS
RQ_STATUS = rec.REG_RQ_STATUS
RQ_THRESHOLD = rec.REG_RQ_THRESHOLD
RQ_DATA = [rec.REG_RQ_DATA0, rec.REG_RQ_DATA1, rec.REG_RQ_DATA2, rec.REG_RQ_DATA3]
RQ_POP = rec.REG_RQ_POP
PARITY_INJECT = rec.REG_PARITY_INJECT
QUIESCE_CFG = rec.REG_QUIESCE_CFG
CLOCK_CFG = rec.REG_CLOCK_CFG
FUSE_CTRL = rec.REG_FUSE_CTRL
FUSE_STATUS = rec.REG_FUSE_STATUS
TRIM_STATUS = rec.REG_TRIM_STATUS
BUILD = rec.REG_BUILD
CAPTURE_TABLE = [rec.REG_CAPTURE_TABLE0, rec.REG_CAPTURE_TABLE1]
DUMP_BASE = rec.REG_DUMP_BASE
DUMP_SIZE = rec.REG_DUMP_SIZE
DUMP_LIMIT = rec.REG_DUMP_LIMIT
DUMP_TIMEOUT = rec.REG_DUMP_TIMEOUT
DUMP_PTR = rec.REG_DUMP_PTR
DUMP_STATUS = rec.REG_DUMP_STATUS
DUMP_REGS = rec.DUMP_REGISTERS

KEY_FIRST = rec.KEY_FIRST
KEY_SECOND = rec.KEY_SECOND
ID_VALUE = rec.ID_VALUE

MAPPED = set(dbg.MAPPED_REGISTERS)
WRITABLE = MAPPED - set(dbg.READ_ONLY_REGISTERS)

SESSION_RESET = rec.SESSION_RESET
SESSION_BOOT = rec.SESSION_BOOT
SESSION_OFFLINE = rec.SESSION_OFFLINE
SESSION_IDLE = rec.SESSION_IDLE
SESSION_ONLINE = rec.SESSION_ONLINE
SESSION_CLOSING = rec.SESSION_CLOSING

FAULT_KEY_SEQUENCE = rec.FAULT_KEY_SEQUENCE
FAULT_PARITY = rec.FAULT_PARITY
RQ_DEPTH = rec.RQ_DEPTH
NUM_PARTITIONS = rec.NUM_PARTITIONS
NUM_GROUPS = rec.NUM_GROUPS
NUM_ENGINES = rec.NUM_ENGINES

APB = "apb"
DEBUG = "debug"


class RegsModel(dbg.Registers):
    """The register block cycle by cycle: the access rules of the reference model, applied at
    the cycle each access takes effect, and the arbitration of the shared access path."""

    def __init__(self, online_en, repair_en, osc_en):
        super().__init__(rec.Build(online_en=online_en, repair_en=repair_en, osc_en=osc_en))

    @property
    def online_en(self):
        return self.build.online_en

    @property
    def repair_en(self):
        return self.build.repair_en

    @property
    def osc_en(self):
        return self.build.osc_en

    def reset(self):
        super().reset()
        # the dump unit clears its pointer with the core reset
        self.dump_ptr = 0
        self.pulses = {}
        self.updates = {}
        self.cycle = 0
        self.mismatch_history = [False, False, False]
        self.alert_previous = False
        self.same_cycle_push_pop = 0
        self.last_record_push_pop = 0
        # APB goes first after a cold reset
        self.last_served = DEBUG
        self.taken = {APB: 0, DEBUG: 0}
        self.meetings = {APB: 0, DEBUG: 0}

    def logical(self):
        """Register state seen by an access taken now, after every access taken before it.
        The access answered in this cycle takes effect only at its end, so it is applied here."""
        view = self.snapshot()
        for kind, argument in self.updates.get(self.cycle, []):
            view.apply(kind, argument)
        # the status clears and sets go out in this cycle, and the sticky bits follow at its end
        pulses = self.pulses.get(self.cycle, {})
        view.apply_pulses({name: value for name, value in pulses.items() if name != "key_fault"})
        return view

    def choose(self, apb_waiting, debug_waiting):
        """The requester taken in this cycle, None when neither waits."""
        if apb_waiting and debug_waiting:
            winner = APB if self.last_served == DEBUG else DEBUG
            self.meetings[winner] += 1
        elif apb_waiting or debug_waiting:
            winner = APB if apb_waiting else DEBUG
        else:
            return None
        self.last_served = winner
        self.taken[winner] += 1
        return winner

    def access(self, address, write, data, strobe=dbg.FULL_STROBE):
        """Called in the cycle the access is taken; returns the expected (error, data) answer."""
        view = self.logical()
        if not write:
            return view.read(address)
        error, fault, operations, pulses = view.write_operations(address, data, strobe)
        completion = self.cycle + 1
        self.updates.setdefault(completion, []).extend(operations)
        scheduled = self.pulses.setdefault(completion, {})
        scheduled.update(pulses)
        if fault:
            scheduled["key_fault"] = 1
        return error, 0

    def clock(self, push, record, boot_config):
        """End of the current cycle: apply its writes, push and boot load."""
        level_before = len(self.queue)
        threshold_before = self.config["queue_threshold"]
        popped = False
        for kind, argument in self.updates.pop(self.cycle, []):
            self.apply(kind, argument)
            popped |= kind == "pop"
        # the session state input stands for the scheduler here, and it never leaves idle
        self.starting = False
        if push:
            assert len(self.queue) < RQ_DEPTH or popped
            if popped:
                self.same_cycle_push_pop += 1
                self.last_record_push_pop += int(not self.queue)
            self.queue.append(record)
        if boot_config is not None:
            self.boot_load(*rec.unpack_boot_config(boot_config))
        self.pulses.pop(self.cycle, None)
        self.mismatch_history = self.mismatch_history[1:] + [self.mismatch()]
        self.alert_previous = threshold_before != 0 and level_before >= threshold_before
        self.cycle += 1

    def expected_ptr_reset(self, boot_config):
        """o_dump_ptr_reset in the cycle that ends now; boot_config is the boot load of this
        cycle, None without one. The load itself takes effect at the end of the cycle."""
        pulses = dict(self.pulses.get(self.cycle, {}))
        if boot_config is not None:
            pulses.update(self.snapshot().boot_load(*rec.unpack_boot_config(boot_config)))
        return int(bool(pulses.get("dump_ptr_reset")))

    def expected_outputs(self):
        pulses = self.pulses.get(self.cycle, {})
        events = 0
        if pulses.get("key_fault"):
            events |= 1 << FAULT_KEY_SEQUENCE
        # the registered checker pulses one cycle after a mismatch starts
        before, previous, _ = self.mismatch_history
        if previous and not before:
            events |= 1 << FAULT_PARITY
        return {
            "o_config": self.config_word(),
            "o_dump_config": self.dump_word(),
            "o_rq_level": len(self.queue),
            "o_fault_clear": pulses.get("fault_clear", 0),
            "o_inject_clear": pulses.get("inject_clear", 0),
            "o_inject_set": pulses.get("inject_set", 0),
            "o_event_clear": pulses.get("event_clear", 0),
            "o_online_cmd": pulses.get("online_cmd", 0) if self.online_en else 0,
            "o_fault_events": events,
            "o_queue_alert": int(self.alert_previous),
        }


class Request:
    """One access of either requester; presented and taken are model cycles."""

    __slots__ = ("port", "write", "address", "data", "strobe", "presented", "taken", "expected")

    def __init__(self, port, write, address, data, strobe):
        self.port = port
        self.write = write
        self.address = address
        self.data = data
        self.strobe = strobe
        self.presented = None
        self.taken = None
        self.expected = None

    def describe(self):
        kind = "write" if self.write else "read"
        return f"{self.port} {kind} {self.address:#05x} data {self.data:#x} strobe {self.strobe:#x}"


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.model = RegsModel(os.environ.get("ONLINE_EN", "1") == "1",
                               os.environ.get("REPAIR_EN", "1") == "1",
                               os.environ.get("OSC_EN", "1") == "1")
        self.generation = 0
        self.push_rate = 0.0
        self.push_on_completion = False
        self.push_before_completion = False
        self.forced_pushes = set()
        self.parity_events = 0
        self.key_events = 0
        self.checked_cycles = 0
        self.reset_sampled = True
        self.waiting = {APB: None, DEBUG: None}
        self.answers = {}
        self.debug_busy = False
        self.history = deque(maxlen=6)
        self.ptr_resets = 0

    # setup
    def drive_idle_inputs(self):
        for name in ("i_psel", "i_penable", "i_pwrite", "i_paddr", "i_pwdata", "i_pstrb",
                     "i_pprot", "i_fault_status", "i_inject_status", "i_session_event",
                     "i_boot_status", "i_boot_config_valid", "i_boot_config", "i_session_state",
                     "i_session_target", "i_push_valid", "i_push_record", "i_fuse_load_done",
                     "i_fuse_bad_count", "i_trim_codes", "i_dbg_valid", "i_dbg_request", "i_dump_ptr",
                     "i_dump_busy", "i_dump_hung", "i_dump_next_seq"):
            getattr(self.dut, name).value = 0
        # the boot unit holds the reset table until a capture table record is loaded
        self.set_capture_table(rec.CAPTURE_TABLE_RESET)

    async def start(self):
        dut = self.dut
        Clock(dut.i_clk, 2500, unit="ps").start()
        self.drive_idle_inputs()
        dut.i_rst_n.value = 0
        # registers take their reset value at the first edge with reset low
        await FallingEdge(dut.i_clk)
        for _ in range(3):
            await FallingEdge(dut.i_clk)
            assert int(dut.o_pready.value) == 0
            assert int(dut.o_dbg_ready.value) == 0
        self.start_checks()
        cocotb.start_soon(self.pusher())
        dut.i_rst_n.value = 1
        await FallingEdge(dut.i_clk)

    def start_checks(self):
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.arbiter())

    async def monitor(self):
        dut = self.dut
        model = self.model
        while True:
            await RisingEdge(dut.i_clk)
            self.reset_sampled = not int(dut.i_rst_n.value)
            if self.reset_sampled:
                model.reset()
                self.answers = {}
                continue
            push = int(dut.i_push_valid.value)
            record = int(dut.i_push_record.value)
            boot = int(dut.i_boot_config.value) if int(dut.i_boot_config_valid.value) else None
            model.clock(push, record, boot)
            await FallingEdge(dut.i_clk)
            if not int(dut.i_rst_n.value):
                continue
            unit_bench.check_outputs(dut, model.cycle, model.expected_outputs())
            ptr_reset = int(dut.o_dump_ptr_reset.value)
            boot = int(dut.i_boot_config.value) if int(dut.i_boot_config_valid.value) else None
            expected = model.expected_ptr_reset(boot)
            assert ptr_reset == expected, f"cycle {model.cycle}: o_dump_ptr_reset {ptr_reset}, expected {expected}"
            self.ptr_resets += ptr_reset
            # the dump unit's pointer, cleared at the last edge after a reset pulse
            dut.i_dump_ptr.value = model.dump_ptr
            events = int(dut.o_fault_events.value)
            self.parity_events += (events >> FAULT_PARITY) & 1
            self.key_events += (events >> FAULT_KEY_SEQUENCE) & 1
            self.checked_cycles += 1

    # The requests of a cycle are all driven at its falling edge, so the access path is
    # modelled after them, in the read-only phase of that edge.
    async def arbiter(self):
        dut = self.dut
        model = self.model
        while True:
            await FallingEdge(dut.i_clk)
            await ReadOnly()
            self.check_answers()
            if not int(dut.i_rst_n.value):
                continue
            apb = self.waiting[APB]
            debug = self.waiting[DEBUG]
            if apb is not None:
                assert int(dut.i_psel.value) and int(dut.i_penable.value), "APB request without an access phase"
            if debug is not None:
                assert int(dut.i_dbg_valid.value), "debug request without i_dbg_valid"
            winner = model.choose(apb is not None, debug is not None)
            if winner is None:
                continue
            request = self.waiting[winner]
            self.waiting[winner] = None
            request.taken = model.cycle
            request.expected = model.access(request.address, request.write, request.data, request.strobe)
            self.answers[model.cycle + 1] = request
            self.history.append(f"cycle {model.cycle}: {request.describe()} -> {request.expected}")

    def check_answers(self):
        dut = self.dut
        cycle = self.model.cycle
        request = None if self.reset_sampled else self.answers.pop(cycle, None)
        ready = {APB: int(dut.o_pready.value), DEBUG: int(dut.o_dbg_ready.value)}
        for port in (APB, DEBUG):
            due = request is not None and request.port == port
            assert ready[port] == int(due), (
                f"cycle {cycle}: {port} ready {ready[port]}, expected {int(due)}"
                + (f" for {request.describe()}" if due else ""))
        if request is None:
            return
        if request.port == APB:
            answer = int(dut.o_pslverr.value), int(dut.o_prdata.value)
        else:
            answer = dbg.unpack_response(int(dut.o_dbg_response.value))
        error, data = request.expected
        taken = "; ".join(self.history)
        assert answer[0] == int(error), f"{request.describe()}: error {answer[0]}, expected {int(error)}; taken: {taken}"
        if not request.write or request.port == DEBUG:
            # a debug write answers with data 0, as DBG_ACCESS captures it
            assert answer[1] == data, (
                f"{request.describe()}: data {answer[1]:#010x}, expected {data:#010x}; taken: {taken}")

    async def pusher(self):
        dut = self.dut
        while True:
            await FallingEdge(self.dut.i_clk)
            forced = self.model.cycle in self.forced_pushes
            self.forced_pushes.discard(self.model.cycle)
            push = ((forced or random.random() < self.push_rate)
                    and len(self.model.queue) < RQ_DEPTH and int(dut.i_rst_n.value))
            dut.i_push_valid.value = int(push)
            dut.i_push_record.value = random.getrandbits(128) if push else 0

    # apb requester
    async def access(self, address, write, data=0, strobe=0xF):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.generation += 1
        generation = self.generation
        dut.i_psel.value = 1
        dut.i_penable.value = 0
        dut.i_pwrite.value = int(write)
        dut.i_paddr.value = address
        dut.i_pwdata.value = data if write else random.getrandbits(32)
        dut.i_pstrb.value = strobe if write else 0
        dut.i_pprot.value = random.getrandbits(3)

        await FallingEdge(dut.i_clk)
        dut.i_penable.value = 1
        request = Request(APB, write, address, data, strobe)
        request.presented = self.model.cycle
        self.waiting[APB] = request
        if write and address == RQ_POP:
            if self.push_on_completion:
                self.forced_pushes.add(self.model.cycle + 1)
            if self.push_before_completion:
                self.forced_pushes.add(self.model.cycle)

        waits = 0
        while True:
            await FallingEdge(dut.i_clk)
            if int(dut.o_pready.value):
                break
            waits += 1
            assert waits < 2, f"{request.describe()}: more than two wait states"
        waits += 1
        assert request.taken is not None and waits == request.taken - request.presented + 1, (
            f"{request.describe()}: {waits} wait states, taken {request.taken} presented {request.presented}")
        error = int(dut.o_pslverr.value)
        read_data = int(dut.o_prdata.value)
        cocotb.start_soon(self.release(generation))
        return error, read_data

    async def release(self, generation):
        await FallingEdge(self.dut.i_clk)
        if self.generation == generation:
            self.dut.i_psel.value = 0
            self.dut.i_penable.value = 0

    # these return once the access has taken effect
    async def write(self, address, data, strobe=0xF):
        error, _ = await self.access(address, True, data, strobe)
        await FallingEdge(self.dut.i_clk)
        return error

    async def read(self, address):
        error, data = await self.access(address, False)
        await FallingEdge(self.dut.i_clk)
        return data, error

    async def unlock(self):
        assert await self.write(KEY, KEY_FIRST) == 0
        assert await self.write(KEY, KEY_SECOND) == 0
        assert not self.model.locked

    async def pop(self):
        """Pop as firmware does: the head sequence number read from RQ_STATUS, written back."""
        status, _ = await self.read(RQ_STATUS)
        return await self.write(RQ_POP, rec.RQ_STATUS_LAYOUT.get(status, "sequence"))

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.i_clk)

    # debug requester, with the bridge's handshake: the request is held until the cycle of
    # o_dbg_ready and dropped in the next one
    async def present_debug(self, write, address, data=0):
        """Raise a debug request at the next falling edge; returns it."""
        dut = self.dut
        await FallingEdge(dut.i_clk)
        assert not self.debug_busy, "second debug request before the first was answered"
        self.debug_busy = True
        dut.i_dbg_valid.value = 1
        dut.i_dbg_request.value = dbg.pack_request(write, address, data if write else random.getrandbits(32))
        request = Request(DEBUG, write, address, data if write else 0, 0xF)
        request.presented = self.model.cycle
        self.waiting[DEBUG] = request
        return request

    async def finish_debug(self, request, limit=2):
        """Wait for the answer to a presented request, then drop it; returns (error, data)."""
        dut = self.dut
        waited = 0
        while True:
            await FallingEdge(dut.i_clk)
            if int(dut.o_dbg_ready.value):
                break
            waited += 1
            assert waited < limit, f"{request.describe()}: no answer within {limit} cycles"
        answer = dbg.unpack_response(int(dut.o_dbg_response.value))
        assert request.taken is not None and request.taken + 1 == self.model.cycle
        await FallingEdge(dut.i_clk)
        dut.i_dbg_valid.value = 0
        dut.i_dbg_request.value = random.getrandbits(dbg.REQUEST_LAYOUT.width)
        self.debug_busy = False
        return int(answer[0]), answer[1]

    async def debug(self, write, address, data=0):
        request = await self.present_debug(write, address, data)
        return await self.finish_debug(request)

    async def debug_write(self, address, data):
        error, _ = await self.debug(True, address, data)
        return error

    async def debug_read(self, address):
        error, data = await self.debug(False, address)
        return data, error

    # testbench inputs, applied with the model's copy
    def set_session(self, state, target=0):
        self.model.set_session(state, target)
        self.dut.i_session_state.value = state
        self.dut.i_session_target.value = target

    def set_status(self, **values):
        for name, value in values.items():
            setattr(self.model, name, value)
            getattr(self.dut, "i_" + name).value = value

    def set_capture_table(self, table):
        self.model.capture_table = tuple(table)
        self.dut.i_capture_table.value = rec.capture_table_port(table)

    async def boot_load(self, config, dump=rec.DUMP_CONFIG_RESET):
        """One configuration pulse; header values not given are 0."""
        await FallingEdge(self.dut.i_clk)
        self.dut.i_boot_config.value = rec.pack_boot_config(config, dump)
        self.dut.i_boot_config_valid.value = 1
        await FallingEdge(self.dut.i_clk)
        self.dut.i_boot_config_valid.value = 0


async def new_bench(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


@cocotb.test()
async def reset_values(dut):
    bench = await new_bench(dut)
    model = bench.model
    assert len(dut.o_config) == rec.CONFIG_LAYOUT.width
    assert len(dut.o_dump_config) == rec.DUMP_CONFIG_LAYOUT.width
    assert len(dut.i_boot_config) == rec.BOOT_CONFIG_PORT_LAYOUT.width
    for address in sorted(MAPPED):
        data, error = await bench.read(address)
        assert error == 0
        if address in rec.REGISTER_RESET and not model.absent(address):
            assert data == rec.REGISTER_RESET[address], f"{address:#x} resets to {data:#x}"
    data, _ = await bench.read(BUILD)
    assert data == model.build.build_register()


@cocotb.test()
async def access_right_after_reset(dut):
    # psel and penable held high through reset must not be answered
    bench = Bench(dut)
    Clock(dut.i_clk, 2500, unit="ps").start()
    bench.drive_idle_inputs()
    dut.i_rst_n.value = 0
    dut.i_psel.value = 1
    dut.i_penable.value = 1
    dut.i_paddr.value = ID
    await FallingEdge(dut.i_clk)
    for _ in range(4):
        await FallingEdge(dut.i_clk)
        assert int(dut.o_pready.value) == 0

    # the setup phase lies in the first cycle after reset
    read = cocotb.start_soon(bench.read(ID))
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    bench.start_checks()
    data, error = await read
    assert (data, error) == (ID_VALUE, 0)


@cocotb.test()
async def key_sequence(dut):
    bench = await new_bench(dut)
    model = bench.model
    bench.set_session(SESSION_IDLE)

    # locked writes fail and change nothing
    for address in sorted(WRITABLE - {KEY, LOCK}):
        assert await bench.write(address, 0x5A5A5A5A) == 1
    assert model.locked and bench.key_events == 0

    # wrong first value
    assert await bench.write(KEY, 0x12345678) == 0
    await bench.cycles(2)
    assert bench.key_events == 1 and model.locked

    # sequence broken by another write
    assert await bench.write(KEY, KEY_FIRST) == 0
    assert await bench.write(BUDGET, 0x123) == 1
    assert await bench.write(KEY, KEY_SECOND) == 0
    await bench.cycles(2)
    assert bench.key_events == 3 and model.locked
    data, _ = await bench.read(BUDGET)
    assert data == 0xFFF

    # sequence broken by a write to an unmapped address
    assert await bench.write(KEY, KEY_FIRST) == 0
    assert await bench.write(0x200, 0) == 1
    assert await bench.write(KEY, KEY_SECOND) == 0
    await bench.cycles(2)
    assert bench.key_events == 5 and model.locked

    # the first key twice restarts the sequence
    assert await bench.write(KEY, KEY_FIRST) == 0
    assert await bench.write(KEY, KEY_FIRST) == 0
    assert await bench.write(KEY, KEY_SECOND) == 0
    await bench.cycles(2)
    assert bench.key_events == 7 and model.locked

    # a partial strobe is a wrong key but still answers OKAY
    assert await bench.write(KEY, KEY_FIRST, strobe=0x7) == 0
    await bench.cycles(2)
    assert bench.key_events == 8 and model.locked

    # reads between the two keys are allowed
    assert await bench.write(KEY, KEY_FIRST) == 0
    await bench.read(ID)
    await bench.read(LOCK)
    assert await bench.write(KEY, KEY_SECOND) == 0
    await bench.cycles(2)
    assert bench.key_events == 8 and not model.locked
    data, _ = await bench.read(LOCK)
    assert data == 0

    # unlocked writes take effect
    assert await bench.write(BUDGET, 0x123) == 0
    data, _ = await bench.read(BUDGET)
    assert data == 0x123

    # relock, writing 0 is ignored and writing 1 works also while locked
    assert await bench.write(LOCK, 0) == 0
    assert not model.locked
    assert await bench.write(LOCK, 1) == 0
    assert model.locked
    assert await bench.write(LOCK, 1) == 0
    assert await bench.write(BUDGET, 0x456) == 1
    data, _ = await bench.read(LOCK)
    assert data == 1


@cocotb.test()
async def strobes_and_addresses(dut):
    bench = await new_bench(dut)
    bench.set_session(SESSION_IDLE)
    await bench.unlock()
    for address in sorted(WRITABLE - {KEY}):
        for strobe in (0x0, 0x1, 0x7, 0xE, 0x8):
            assert await bench.write(address, random.getrandbits(32), strobe) == 1
    for _ in range(40):
        address = random.choice([random.randrange(0x078, 0x1000),
                                 random.randrange(0, 0x078) | random.randrange(1, 4)])
        if address in MAPPED:
            continue
        await bench.write(address, random.getrandbits(32))
        data, error = await bench.read(address)
        assert (data, error) == (0, 1)
    assert not bench.model.locked


@cocotb.test()
async def idle_only_and_session_start(dut):
    bench = await new_bench(dut)
    model = bench.model
    await bench.unlock()
    for state in range(8):
        bench.set_session(state)
        for address in (BUDGET, QUIESCE_CFG, CLOCK_CFG):
            error = await bench.write(address, random.getrandbits(32))
            assert error == int(state != SESSION_IDLE)
        for target in (0, 7, 15, 16, 17, 31):
            await bench.write(SESSION_CTRL, (1 << 8) | target)
    bench.set_session(SESSION_IDLE)
    assert await bench.write(SESSION_CTRL, 3) == int(not model.online_en)
    await bench.write(LOCK, 1)
    assert await bench.write(SESSION_CTRL, (1 << 8) | 3) == 1


@cocotb.test()
async def boot_config_load(dut):
    bench = await new_bench(dut)
    bench.set_session(SESSION_BOOT)
    values = {"quiesce_timeout": 0x1234, "quiesce_debounce": 0x0042, "clksel_timeout": 0x0777,
              "lock_timeout": 0x0101, "reset_policy": 0x9A5A5A5A, "budget": 0x0AB}
    await bench.boot_load(values)
    await bench.cycles(2)
    assert (await bench.read(BUDGET))[0] == 0x0AB
    assert (await bench.read(RESET_POLICY))[0] == 0x9A5A5A5A
    assert (await bench.read(QUIESCE_CFG))[0] == 0x12340042
    assert (await bench.read(CLOCK_CFG))[0] == 0x07770101
    await bench.unlock()
    assert await bench.write(RESET_POLICY, 0) == 1
    assert await bench.write(BUDGET, 1) == 1
    bench.set_session(SESSION_IDLE)
    assert await bench.write(BUDGET, 1) == 0
    assert bench.parity_events == 0


@cocotb.test()
async def status_views(dut):
    bench = await new_bench(dut)
    for _ in range(20):
        bench.set_status(fault_status=random.getrandbits(rec.NUM_FAULT_SOURCES),
                         inject_status=random.getrandbits(2),
                         session_event=random.getrandbits(1),
                         boot_status=random.getrandbits(23),
                         fuse_load_done=random.getrandbits(1),
                         fuse_bad_count=random.getrandbits(8),
                         trim_codes=random.getrandbits(16))
        bench.set_session(random.randrange(6), random.getrandbits(5))
        for address in (FAULT_STATUS, EVENT_STATUS, BOOT_STATUS, SESSION_STATUS, FUSE_STATUS,
                        TRIM_STATUS):
            await bench.read(address)


def random_dump_config():
    """Boot-loaded dump fields as the boot unit delivers them, inside their ranges."""
    size = random.getrandbits(25) << 7
    base = random.randrange(0, (1 << 32) - size + 1, 128)
    return {"base": base, "size": size, "limit": random.randrange(rec.MAX_DUMP_LIMIT + 1),
            "timeout": random.getrandbits(16)}


def random_capture_table():
    return tuple(rec.CaptureProc(random.randrange(1, 16), bool(random.getrandbits(1)))
                 for _ in range(rec.CAPTURE_ENTRIES))


@cocotb.test()
async def capture_table_readback(dut):
    bench = await new_bench(dut)
    model = bench.model
    bench.set_session(SESSION_IDLE)

    # one entry at a time, so a swapped entry or field shows
    for entry in range(rec.CAPTURE_ENTRIES):
        for proc in (rec.CaptureProc(0b1000, True), rec.CaptureProc(0b0101), rec.CaptureProc(0b1111, True)):
            table = list(rec.CAPTURE_TABLE_RESET)
            table[entry] = proc
            bench.set_capture_table(table)
            for address in CAPTURE_TABLE:
                await bench.read(address)

    # random tables, read locked and unlocked; writes are refused and change nothing
    for step in range(24):
        if step == 12:
            await bench.unlock()
        bench.set_capture_table(random_capture_table())
        for address in CAPTURE_TABLE:
            for strobe in (0xF, 0x1):
                assert await bench.write(address, random.getrandbits(32), strobe) == 1
            data, error = await bench.read(address)
            assert error == 0
            assert data == rec.capture_table_registers(model.capture_table)[address]
    assert not model.locked

    # the read-back is not part of the configuration parity
    await bench.cycles(4)
    assert bench.parity_events == 0


@cocotb.test()
async def fault_and_event_clears(dut):
    bench = await new_bench(dut)
    await bench.unlock()
    for _ in range(10):
        await bench.write(FAULT_STATUS, random.getrandbits(32))
        await bench.write(FAULT_INJECT, random.getrandbits(32))
        await bench.write(EVENT_STATUS, random.getrandbits(32))
        await bench.write(FAULT_IRQ_EN, random.getrandbits(32))
        await bench.write(FAULT_CLASS0, random.getrandbits(32))
        await bench.write(FAULT_CLASS1, random.getrandbits(32))
        await bench.read(FAULT_IRQ_EN)
        await bench.read(FAULT_CLASS1)


def head_number(bench, upper=0):
    """RQ_POP data naming the model's head record, with bits above the number that must be ignored."""
    return bench.model.logical().sequence | upper << rec.RQ_SEQ_W


@cocotb.test()
async def result_queue(dut):
    bench = await new_bench(dut)
    model = bench.model
    await bench.unlock()

    # empty queue
    assert await bench.write(RQ_POP, 0) == 1
    for address in RQ_DATA:
        assert (await bench.read(address))[0] == 0

    # fill to full while checking the alert threshold
    await bench.write(RQ_THRESHOLD, 40)
    bench.push_rate = 1.0
    while len(model.queue) < RQ_DEPTH:
        await bench.read(RQ_STATUS)
    bench.push_rate = 0.0
    await bench.cycles(3)
    data, _ = await bench.read(RQ_STATUS)
    assert data == 0x200 | RQ_DEPTH
    assert int(dut.o_queue_alert.value) == 1

    # drain with pushes meeting pops
    bench.push_rate = 0.05
    for step in range(150):
        await bench.read(random.choice(RQ_DATA))
        if model.queue:
            bench.push_on_completion = step % 3 == 0
            assert await bench.write(RQ_POP, head_number(bench, random.getrandbits(24))) == 0
            bench.push_on_completion = False
    assert model.same_cycle_push_pop >= 50, model.same_cycle_push_pop

    # every cycle a push while popping
    bench.push_rate = 1.0
    for _ in range(20):
        await bench.write(RQ_POP, head_number(bench))
    bench.push_rate = 0.0
    while model.queue:
        await bench.read(RQ_DATA[0])
        await bench.pop()
    data, _ = await bench.read(RQ_STATUS)
    assert data == 0x100 | model.sequence << rec.RQ_SEQ_LSB
    assert await bench.write(RQ_POP, head_number(bench)) == 1

    # pops of the last record meeting a push
    await bench.write(RQ_THRESHOLD, 1)
    bench.push_on_completion = True
    for _ in range(3):
        bench.forced_pushes.add(model.cycle + 1)
        await bench.cycles(2)
        assert len(model.queue) == 1
        for _ in range(5):
            await bench.write(RQ_POP, head_number(bench))
            for address in RQ_DATA:
                await bench.read(address)
        bench.push_on_completion = False
        await bench.write(RQ_POP, head_number(bench))
        assert not model.queue
        bench.push_on_completion = True
    bench.push_on_completion = False
    assert model.last_record_push_pop == 15, model.last_record_push_pop

    # a push into the empty RAM right before a pop needs the written word at once
    bench.push_before_completion = True
    for level in (1, 2, 3, 1, 2, 3):
        bench.forced_pushes.update(model.cycle + 1 + step for step in range(level))
        await bench.cycles(level + 2)
        assert len(model.queue) == level
        for _ in range(6):
            await bench.write(RQ_POP, head_number(bench))
            await bench.read(random.choice(RQ_DATA))
        bench.push_before_completion = False
        while model.queue:
            await bench.write(RQ_POP, head_number(bench))
        bench.push_before_completion = True
    bench.push_before_completion = False

    # random pushes and pops near empty
    bench.push_rate = 0.1
    for _ in range(100):
        if model.queue:
            await bench.write(RQ_POP, head_number(bench))
        await bench.read(RQ_DATA[random.randrange(4)])
    bench.push_rate = 0.0


@cocotb.test()
async def parity_injection(dut):
    bench = await new_bench(dut)
    await bench.unlock()
    await bench.cycles(4)
    assert bench.parity_events == 0

    assert await bench.write(PARITY_INJECT, 1) == 0
    await bench.cycles(10)
    assert bench.parity_events == 1

    # the mismatch stays until a write recomputes the bit, so no new pulse
    await bench.write(FAULT_STATUS, 0)
    await bench.cycles(10)
    assert bench.parity_events == 1
    await bench.write(FAULT_IRQ_EN, 0x1)
    await bench.cycles(4)
    assert not bench.model.mismatch()

    # a second injection raises it again, writing 0 does nothing, a third flips it back
    assert await bench.write(PARITY_INJECT, 1) == 0
    await bench.cycles(4)
    assert bench.parity_events == 2 and bench.model.mismatch()
    assert await bench.write(PARITY_INJECT, 0) == 0
    await bench.cycles(4)
    assert bench.parity_events == 2 and bench.model.mismatch()
    assert await bench.write(PARITY_INJECT, 1) == 0
    await bench.cycles(4)
    assert bench.parity_events == 2 and not bench.model.mismatch()
    assert await bench.write(PARITY_INJECT, 1) == 0
    await bench.cycles(4)
    assert bench.parity_events == 3

    # locked injection is refused
    await bench.write(LOCK, 1)
    assert await bench.write(PARITY_INJECT, 1) == 1
    await bench.cycles(4)
    assert bench.parity_events == 3


@cocotb.test()
async def random_traffic(dut):
    bench = await new_bench(dut)
    model = bench.model
    addresses = sorted(MAPPED) + [0x090, 0x0FC, 0xFFC, 0x001, 0x016, 0x072]
    for step in range(1500):
        if step % 100 == 0:
            bench.set_session(random.choice([SESSION_IDLE, SESSION_IDLE, SESSION_ONLINE,
                                             SESSION_BOOT]), random.getrandbits(5))
            bench.set_status(fault_status=random.getrandbits(rec.NUM_FAULT_SOURCES),
                             trim_codes=random.getrandbits(16), dump_busy=int(random.random() < 0.3),
                             dump_hung=random.getrandbits(1), dump_next_seq=random.getrandbits(8))
            bench.set_capture_table(random_capture_table())
            bench.push_rate = random.choice([0.0, 0.05, 0.3, 0.9])
        if step % 250 == 10 and model.session_state == SESSION_BOOT:
            await bench.boot_load({"budget": random.getrandbits(12),
                                   "reset_policy": random.getrandbits(32),
                                   "lock_timeout": random.getrandbits(16)}, random_dump_config())
        choice = random.random()
        if choice < 0.1:
            await bench.access(KEY, True, random.choice([KEY_FIRST, KEY_SECOND,
                                                         random.getrandbits(32)]))
        elif choice < 0.13:
            await bench.access(KEY, True, KEY_FIRST)
            await bench.access(KEY, True, KEY_SECOND)
        elif choice < 0.15:
            await bench.access(LOCK, True, random.getrandbits(1))
        elif choice < 0.55:
            await bench.access(random.choice(addresses), False)
        else:
            address = random.choice(addresses)
            if address == SESSION_CTRL:
                data = random.getrandbits(1) << 8 | random.getrandbits(5)
            elif address == RQ_POP and random.random() < 0.7:
                data = head_number(bench, random.getrandbits(24))
            elif address in DUMP_REGS:
                data = dump_write_value(address)
            else:
                data = random.getrandbits(32)
            strobe = 0xF if random.random() < 0.85 else random.getrandbits(4)
            await bench.access(address, True, data, strobe)
    assert bench.checked_cycles > 4000
    assert bench.key_events > 0 and bench.parity_events > 0


# tagged pop and the debug port
async def fill(bench, count):
    """Push count records, one a cycle, and wait until they are in."""
    model = bench.model
    target = len(model.queue) + count
    bench.forced_pushes.update(model.cycle + 1 + step for step in range(count))
    await bench.cycles(count + 2)
    assert len(model.queue) == target


def records_of(model):
    return list(model.queue)


@cocotb.test()
async def tagged_pop(dut):
    bench = await new_bench(dut)
    model = bench.model
    await bench.unlock()
    await fill(bench, 3)
    queued = records_of(model)

    # a wrong number, then the right one twice: the repeat is refused and nothing is lost
    assert await bench.write(RQ_POP, 1) == 1
    assert await bench.write(RQ_POP, 0xABCDEF00) == 0
    assert await bench.write(RQ_POP, 0) == 1
    assert records_of(model) == queued[1:]
    data, _ = await bench.read(RQ_STATUS)
    assert rec.RQ_STATUS_LAYOUT.unpack(data) == {"level": 2, "empty": 0, "full": 0, "sequence": 1}
    for index, address in enumerate(RQ_DATA):
        assert (await bench.read(address))[0] == (queued[1] >> (32 * index)) & 0xFFFFFFFF

    # the same from the debug port, and a retried pop from each port in turn
    assert await bench.debug_write(RQ_POP, 0) == 1
    assert await bench.debug_write(RQ_POP, 1) == 0
    assert await bench.write(RQ_POP, 1) == 1
    assert await bench.debug_write(RQ_POP, 1) == 1
    assert records_of(model) == queued[2:]
    data, error = await bench.debug_read(RQ_STATUS)
    assert error == 0 and rec.RQ_STATUS_LAYOUT.get(data, "sequence") == 2

    # an empty queue refuses its own head number
    assert await bench.write(RQ_POP, 2) == 0
    assert await bench.write(RQ_POP, 2) == 1
    assert await bench.debug_write(RQ_POP, 3) == 1
    assert not model.queue and model.sequence == 3

    # locked, even the head number is refused
    await fill(bench, 1)
    await bench.write(LOCK, 1)
    assert await bench.write(RQ_POP, 3) == 1
    assert await bench.debug_write(RQ_POP, 3) == 1
    assert len(model.queue) == 1


@cocotb.test()
async def sequence_wrap(dut):
    bench = await new_bench(dut)
    model = bench.model
    await bench.unlock()
    for number in range(300):
        await fill(bench, 1)
        if number % 2:
            data, _ = await bench.debug_read(RQ_STATUS)
        else:
            data, _ = await bench.read(RQ_STATUS)
        sequence = rec.RQ_STATUS_LAYOUT.get(data, "sequence")
        assert sequence == number % 256
        assert await bench.write(RQ_POP, (sequence - 1) % 256) == 1
        if number % 3:
            assert await bench.debug_write(RQ_POP, sequence) == 0
        else:
            assert await bench.write(RQ_POP, sequence) == 0
        assert await bench.debug_write(RQ_POP, sequence) == 1
    assert model.popped == 300
    data, _ = await bench.read(RQ_STATUS)
    assert data == 0x100 | (300 % 256) << rec.RQ_SEQ_LSB

    # a cold reset starts the count again
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 0
    await bench.cycles(3)
    dut.i_rst_n.value = 1
    data, _ = await bench.read(RQ_STATUS)
    assert data == 0x100


def write_value(bench, address):
    if address == SESSION_CTRL:
        return 1 << 8 | random.choice([3, 16, 17, random.getrandbits(5)])
    if address == RQ_POP:
        return head_number(bench, random.getrandbits(24)) if random.random() < 0.7 else random.getrandbits(32)
    if address in DUMP_REGS:
        return dump_write_value(address)
    return random.getrandbits(32)


def dump_write_value(address):
    """A dump register value that is legal about half of the time."""
    if random.random() < 0.5:
        return random.getrandbits(32)
    if address in (DUMP_BASE, DUMP_SIZE):
        return random.choice([0, 0x80, 0x80000000, 0xFFFFFF80, random.getrandbits(25) << 7,
                              random.getrandbits(12) << 7])
    if address == DUMP_LIMIT:
        return random.choice([0, rec.MAX_DUMP_LIMIT, rec.MAX_DUMP_LIMIT + 1, random.getrandbits(20)])
    if address == DUMP_TIMEOUT:
        return random.getrandbits(16)
    return 0


@cocotb.test()
async def debug_register_classes(dut):
    bench = await new_bench(dut)
    model = bench.model
    bench.set_status(fault_status=random.getrandbits(rec.NUM_FAULT_SOURCES), boot_status=random.getrandbits(23),
                     trim_codes=random.getrandbits(16), fuse_bad_count=7, fuse_load_done=1)
    unmapped = [0x090, 0x0FC, 0xFFC, 0x002, 0x015, 0x803]
    refused = 0
    for locked in (True, False):
        if not locked:
            await bench.unlock()
        for state in (SESSION_IDLE, SESSION_ONLINE, SESSION_BOOT):
            bench.set_session(state, random.getrandbits(5))
            await fill(bench, 2)
            for address in sorted(MAPPED - {KEY, LOCK}) + unmapped:
                data, error = await bench.debug_read(address)
                assert error == int(address not in MAPPED)
                value = write_value(bench, address)
                if await bench.debug_write(address, value):
                    refused += 1
                    # APB is refused in the same way, and a refused write changed nothing
                    assert await bench.write(address, value) == 1
                    assert await bench.debug_read(address) == (data, error)
            assert model.locked == locked
    assert refused > 40

    # LOCK and KEY from the debug port
    assert await bench.debug_write(LOCK, 0) == 0
    assert (await bench.debug_read(LOCK))[0] == 0
    assert await bench.debug_write(LOCK, 1) == 0
    assert (await bench.debug_read(LOCK)) == (1, 0)
    assert await bench.debug_write(KEY, random.getrandbits(32)) == 0
    assert (await bench.debug_read(KEY)) == (0, 0)
    assert await bench.debug_write(KEY, KEY_FIRST) == 0
    assert await bench.debug_write(KEY, KEY_SECOND) == 0
    assert not model.locked


@cocotb.test()
async def keys_from_both_ports(dut):
    bench = await new_bench(dut)
    model = bench.model
    bench.set_session(SESSION_IDLE)

    # first key from APB, second from the debug port
    assert await bench.write(KEY, KEY_FIRST) == 0
    assert await bench.debug_write(KEY, KEY_SECOND) == 0
    await bench.cycles(2)
    assert not model.locked and bench.key_events == 0
    assert (await bench.debug_read(LOCK)) == (0, 0)
    await bench.write(LOCK, 1)

    # and the other way round, with reads from both between
    assert await bench.debug_write(KEY, KEY_FIRST) == 0
    await bench.read(ID)
    await bench.debug_read(BUDGET)
    assert await bench.write(KEY, KEY_SECOND) == 0
    await bench.cycles(2)
    assert not model.locked and bench.key_events == 0
    await bench.debug_write(LOCK, 1)

    # a debug write between the keys breaks the sequence, raises the fault and is refused
    assert await bench.write(KEY, KEY_FIRST) == 0
    assert await bench.debug_write(BUDGET, 0x123) == 1
    assert await bench.write(KEY, KEY_SECOND) == 0
    await bench.cycles(2)
    assert model.locked and bench.key_events == 2
    assert (await bench.debug_read(BUDGET)) == (0xFFF, 0)

    # so does an APB write between two debug keys, and a refused debug write to a read-only register
    assert await bench.debug_write(KEY, KEY_FIRST) == 0
    assert await bench.write(RQ_THRESHOLD, 3) == 1
    assert await bench.debug_write(KEY, KEY_SECOND) == 0
    assert await bench.write(KEY, KEY_FIRST) == 0
    assert await bench.debug_write(ID, 0) == 1
    assert await bench.write(KEY, KEY_SECOND) == 0
    await bench.cycles(2)
    assert model.locked and bench.key_events == 6

    # while unlocked the fault is raised and the write is taken
    await bench.unlock()
    assert await bench.write(KEY, KEY_FIRST) == 0
    assert await bench.debug_write(BUDGET, 0x123) == 0
    await bench.cycles(2)
    assert not model.locked and bench.key_events == 7
    assert (await bench.read(BUDGET)) == (0x123, 0)


async def meet(bench, apb, debug, offset=1):
    """An APB access and a debug request started together, the debug request presented
    offset cycles after the APB setup phase (1 puts both in the same cycle). Returns both
    answers and the requester the model takes first."""
    meetings = dict(bench.model.meetings)

    async def later():
        await bench.cycles(offset)
        return await bench.debug(*debug)

    apb_task = cocotb.start_soon(bench.access(*apb))
    debug_task = cocotb.start_soon(later())
    apb_answer = await apb_task
    debug_answer = await debug_task
    await bench.cycles(1)
    winner = next((port for port in (APB, DEBUG) if bench.model.meetings[port] != meetings[port]), None)
    return apb_answer, debug_answer, winner


@cocotb.test()
async def requests_meeting(dut):
    bench = await new_bench(dut)
    model = bench.model
    bench.set_session(SESSION_IDLE)

    # APB goes first after reset, then whoever was not served last
    _, _, winner = await meet(bench, (ID, False), (False, LOCK))
    assert winner == APB
    _, _, winner = await meet(bench, (ID, False), (False, LOCK))
    assert winner == APB
    await bench.read(ID)
    _, _, winner = await meet(bench, (ID, False), (False, LOCK))
    assert winner == DEBUG

    # one cycle apart either way they do not meet
    for offset in (0, 2, 3):
        _, _, winner = await meet(bench, (ID, False), (False, LOCK), offset)
        assert winner is None

    # the order decides the key sequence
    await bench.debug_read(ID)
    _, _, winner = await meet(bench, (KEY, True, KEY_FIRST), (True, KEY, KEY_SECOND))
    assert winner == APB and not model.locked
    await bench.write(LOCK, 1)
    _, _, winner = await meet(bench, (KEY, True, KEY_FIRST), (True, KEY, KEY_SECOND))
    assert winner == DEBUG and model.locked and model.armed
    assert await bench.debug_write(KEY, KEY_SECOND) == 0
    assert not model.locked

    # and the queue sequence number: two pops of the same record, one refused
    await fill(bench, 4)
    for _ in range(3):
        number = head_number(bench)
        level = len(model.queue)
        (apb_error, _), (debug_error, _), winner = await meet(bench, (RQ_POP, True, number), (True, RQ_POP, number))
        assert winner is not None and sorted((apb_error, debug_error)) == [0, 1]
        assert (apb_error == 0) == (winner == APB) and len(model.queue) == level - 1

    # an access taken right after a write or a pop sees it
    await fill(bench, 2)
    await bench.read(ID)
    _, (_, data), winner = await meet(bench, (BUDGET, True, 0x0AA), (False, BUDGET))
    assert winner == DEBUG and data == 0xFFF
    (_, data), _, winner = await meet(bench, (BUDGET, False), (True, BUDGET, 0x055))
    assert winner == DEBUG and data == 0x055
    await bench.debug_read(ID)
    _, (_, data), winner = await meet(bench, (BUDGET, True, 0x0AA), (False, BUDGET))
    assert winner == APB and data == 0x0AA
    await bench.read(ID)
    _, (_, data), winner = await meet(bench, (RQ_POP, True, head_number(bench)), (False, RQ_STATUS))
    assert winner == DEBUG and rec.RQ_STATUS_LAYOUT.get(data, "sequence") == model.sequence - 1
    await bench.debug_read(ID)
    _, (_, data), winner = await meet(bench, (RQ_POP, True, head_number(bench)), (False, RQ_STATUS))
    assert winner == APB and rec.RQ_STATUS_LAYOUT.get(data, "sequence") == model.sequence

    # an accepted start makes the next access find the block busy
    if model.online_en:
        await bench.debug_read(ID)
        (error, _), (debug_error, _), winner = await meet(bench, (SESSION_CTRL, True, 1 << 8 | 3),
                                                          (True, QUIESCE_CFG, 0x00200020))
        assert winner == APB and (error, debug_error) == (0, 1)
        await bench.read(ID)
        (error, _), (debug_error, _), winner = await meet(bench, (BUDGET, True, 0x0CC), (True, SESSION_CTRL, 1 << 8 | 5))
        assert winner == DEBUG and (error, debug_error) == (1, 0)
        assert await bench.write(BUDGET, 0x0CC) == 0

    # status clears and injection, read by the other requester in the next cycle
    bench.set_status(fault_status=0x1FFFF, inject_status=0, session_event=1)
    await bench.debug_read(ID)
    _, (_, data), winner = await meet(bench, (FAULT_STATUS, True, 0x000F0), (False, FAULT_STATUS))
    assert winner == APB and data == 0x1FF0F
    _, (_, data), winner = await meet(bench, (FAULT_INJECT, True, 3), (False, FAULT_STATUS))
    assert winner == APB and data == 0xC001FFFF
    _, (_, data), winner = await meet(bench, (EVENT_STATUS, True, 1), (False, EVENT_STATUS))
    assert winner == APB and data == 0
    assert model.meetings[APB] >= 3 and model.meetings[DEBUG] >= 3, model.meetings


async def apb_stream(bench, steps, gaps, addresses):
    for _ in range(steps):
        address = random.choice(addresses)
        if random.random() < 0.5:
            await bench.access(address, False)
        else:
            strobe = 0xF if random.random() < 0.9 else random.getrandbits(4)
            await bench.access(address, True, write_value(bench, address), strobe)
        await bench.cycles(random.choice(gaps))


async def debug_stream(bench, steps, gaps, addresses):
    for _ in range(steps):
        address = random.choice(addresses)
        if random.random() < 0.5:
            await bench.debug(False, address)
        else:
            await bench.debug(True, address, write_value(bench, address))
        await bench.cycles(random.choice(gaps))


@cocotb.test()
async def starvation_bound(dut):
    # both requesters as fast as their handshakes allow: every APB access has at most two
    # wait states and every debug request is answered at most two cycles after it is presented
    bench = await new_bench(dut)
    model = bench.model
    bench.set_session(SESSION_IDLE)
    await bench.unlock()
    bench.push_rate = 0.2
    addresses = [ID, BUDGET, RQ_STATUS, RQ_DATA[0], RQ_POP, FAULT_IRQ_EN, RQ_THRESHOLD, LOCK]
    addresses = [address for address in addresses if address != LOCK]
    for apb_gaps, debug_gaps in (([0], [0]), ([0, 0, 1], [0]), ([0], [0, 0, 1]), ([0, 1, 2], [0, 1])):
        await bench.cycles(random.randrange(3))
        apb = cocotb.start_soon(apb_stream(bench, 150, apb_gaps, addresses))
        debug = cocotb.start_soon(debug_stream(bench, 150, debug_gaps, addresses))
        await apb
        await debug
    bench.push_rate = 0.0
    assert model.meetings[APB] > 20 and model.meetings[DEBUG] > 10, model.meetings


@cocotb.test()
async def core_reset_with_debug_waiting(dut):
    bench = await new_bench(dut)
    model = bench.model
    await bench.unlock()
    await fill(bench, 2)

    # a request raised with the reset gets no answer while the reset lasts
    request = await bench.present_debug(True, KEY, KEY_FIRST)
    dut.i_rst_n.value = 0
    await bench.cycles(6)
    assert model.locked and not model.queue

    # still raised when the reset ends, it is taken as a new request
    dut.i_rst_n.value = 1
    assert await bench.finish_debug(request) == (0, 0)
    assert model.armed and model.locked
    assert await bench.write(KEY, KEY_SECOND) == 0
    assert not model.locked

    # dropped with the end of the reset, it is never answered
    request = await bench.present_debug(False, LOCK)
    dut.i_rst_n.value = 0
    await bench.cycles(4)
    dut.i_rst_n.value = 1
    dut.i_dbg_valid.value = 0
    bench.waiting[DEBUG] = None
    bench.debug_busy = False
    await bench.cycles(6)
    assert request.taken is None

    # the reset gives APB the first turn again, although APB was served last before it
    _, _, winner = await meet(bench, (ID, False), (False, LOCK))
    assert winner == APB


@cocotb.test()
async def random_traffic_with_debug(dut):
    bench = await new_bench(dut)
    model = bench.model
    addresses = sorted(MAPPED - {LOCK}) + [0x090, 0xFFC, 0x016]
    for step in range(12):
        bench.set_session(random.choice([SESSION_IDLE, SESSION_IDLE, SESSION_ONLINE, SESSION_BOOT]),
                          random.getrandbits(5))
        bench.set_status(fault_status=random.getrandbits(rec.NUM_FAULT_SOURCES), trim_codes=random.getrandbits(16))
        bench.push_rate = random.choice([0.02, 0.05, 0.3])
        if step % 4 == 3:
            await bench.write(LOCK, 1)
        elif step % 4 == 0:
            await bench.debug_write(KEY, KEY_FIRST)
            await bench.write(KEY, KEY_SECOND)
        apb = cocotb.start_soon(apb_stream(bench, 80, [0, 1, 2, 5], addresses))
        debug = cocotb.start_soon(debug_stream(bench, 80, [0, 0, 1, 3, 7], addresses))
        await apb
        await debug
    bench.push_rate = 0.0
    assert model.meetings[APB] > 10 and model.meetings[DEBUG] > 10, model.meetings
    assert model.popped > 10 and bench.key_events > 0


# scan dump registers
async def dump_value_rules(bench, write, read):
    """Every refused value of the dump registers through one port; write and read are the
    port's access functions."""
    await write(DUMP_BASE, 0)
    await write(DUMP_SIZE, 0)

    # low bits of base and size
    for bit in range(7):
        assert await write(DUMP_BASE, 0x1000 | 1 << bit) == 1
        assert await write(DUMP_SIZE, 0x1000 | 1 << bit) == 1
    assert (await read(DUMP_BASE))[0] == 0 and (await read(DUMP_SIZE))[0] == 0

    # base plus size up to 2^32, from either side
    assert await write(DUMP_SIZE, 0x80000000) == 0
    assert await write(DUMP_BASE, 0x80000000) == 0
    assert await write(DUMP_BASE, 0x80000080) == 1
    assert await write(DUMP_SIZE, 0x80000080) == 1
    assert await write(DUMP_BASE, 0xFFFFFF80) == 1
    assert (await read(DUMP_BASE))[0] == 0x80000000 and (await read(DUMP_SIZE))[0] == 0x80000000
    assert await write(DUMP_BASE, 0) == 0
    assert await write(DUMP_SIZE, 0xFFFFFF80) == 0
    assert await write(DUMP_BASE, 0x80) == 0
    assert await write(DUMP_BASE, 0x100) == 1
    assert await write(DUMP_SIZE, 0xFFFFFF80) == 0
    assert (await read(DUMP_BASE))[0] == 0x80 and (await read(DUMP_SIZE))[0] == 0xFFFFFF80
    assert await write(DUMP_SIZE, 0x1000) == 0
    assert await write(DUMP_BASE, 0xFFFFF000) == 0
    assert await write(DUMP_BASE, 0xFFFFF080) == 1

    # pattern limit at most 2^20
    assert await write(DUMP_LIMIT, rec.MAX_DUMP_LIMIT) == 0
    assert (await read(DUMP_LIMIT))[0] == rec.MAX_DUMP_LIMIT
    for value in (rec.MAX_DUMP_LIMIT + 1, 0x1FFFFF, 0x00200000, 0xFFFFFFFF):
        assert await write(DUMP_LIMIT, value) == 1
    assert await write(DUMP_LIMIT, 0x5A5A5) == 0
    assert (await read(DUMP_LIMIT))[0] == 0x5A5A5

    # timeout bits [31:16]
    assert await write(DUMP_TIMEOUT, 0xFFFF) == 0
    for bit in range(16, 32):
        assert await write(DUMP_TIMEOUT, 1 << bit | 0x12) == 1
    assert await write(DUMP_TIMEOUT, 0) == 0
    assert (await read(DUMP_TIMEOUT))[0] == 0

    # the pointer takes only 0, the status register nothing
    for value in (0x80, 0x1, 0x80000000):
        assert await write(DUMP_PTR, value) == 1
    assert await write(DUMP_PTR, 0) == 0
    assert await write(DUMP_STATUS, 0) == 1

    # a partial strobe is refused on every dump register
    if write == bench.write:
        for address in DUMP_REGS:
            for strobe in (0x0, 0x1, 0x7, 0xE):
                assert await bench.write(address, 0, strobe) == 1


@cocotb.test()
async def dump_register_values(dut):
    bench = await new_bench(dut)
    bench.set_session(SESSION_IDLE)
    await bench.unlock()
    await dump_value_rules(bench, bench.write, bench.read)
    assert bench.model.dump == {"base": 0xFFFFF000, "size": 0x1000, "limit": 0x5A5A5, "timeout": 0}
    await dump_value_rules(bench, bench.debug_write, bench.debug_read)
    await bench.cycles(4)
    assert bench.parity_events == 0


@cocotb.test()
async def dump_lock_and_idle(dut):
    bench = await new_bench(dut)
    legal = {DUMP_BASE: 0x1000, DUMP_SIZE: 0x2000, DUMP_LIMIT: 0x100, DUMP_TIMEOUT: 0x20, DUMP_PTR: 0}
    bench.set_session(SESSION_IDLE)

    # locked
    for address, value in legal.items():
        assert await bench.write(address, value) == 1
        assert await bench.debug_write(address, value) == 1
    assert bench.ptr_resets == 0

    # every state but idle
    await bench.unlock()
    for state in (SESSION_RESET, SESSION_BOOT, SESSION_OFFLINE, SESSION_ONLINE, SESSION_CLOSING):
        bench.set_session(state)
        for address, value in legal.items():
            assert await bench.write(address, value) == 1
            assert await bench.debug_write(address, value) == 1
    assert bench.ptr_resets == 0
    for address, value in rec.DUMP_CONFIG_RESET.items():
        assert bench.model.dump[address] == value

    # idle and unlocked
    bench.set_session(SESSION_IDLE)
    for address, value in legal.items():
        assert await bench.write(address, value) == 0
        assert (await bench.debug_read(address))[0] == value
    assert bench.ptr_resets == 1

    # an accepted start makes the next dump write find the block busy
    if bench.model.online_en:
        await bench.debug_read(ID)
        (error, _), (debug_error, _), winner = await meet(bench, (SESSION_CTRL, True, 1 << 8 | 3),
                                                          (True, DUMP_LIMIT, 0x200))
        assert winner == APB and (error, debug_error) == (0, 1)
        assert (await bench.read(DUMP_LIMIT))[0] == 0x100


@cocotb.test()
async def dump_pointer(dut):
    bench = await new_bench(dut)
    model = bench.model
    bench.set_session(SESSION_IDLE)
    await bench.unlock()

    # the pointer reads through, a written 0 pulses the reset once
    bench.set_status(dump_ptr=0x1280)
    assert await bench.read(DUMP_PTR) == (0x1280, 0)
    assert await bench.debug_read(DUMP_PTR) == (0x1280, 0)
    assert await bench.write(DUMP_PTR, 0) == 0
    assert bench.ptr_resets == 1 and model.dump_ptr == 0
    assert await bench.read(DUMP_PTR) == (0, 0)

    # refused while the dump unit is busy, with no pulse
    bench.set_status(dump_ptr=0xFFFFFF80, dump_busy=1)
    assert await bench.write(DUMP_PTR, 0) == 1
    assert await bench.debug_write(DUMP_PTR, 0) == 1
    assert bench.ptr_resets == 1
    assert await bench.read(DUMP_PTR) == (0xFFFFFF80, 0)
    bench.set_status(dump_busy=0, dump_hung=1)
    assert await bench.debug_write(DUMP_PTR, 0) == 0
    assert bench.ptr_resets == 2

    # a read taken right after the reset write sees 0
    bench.set_status(dump_ptr=0x400, dump_hung=0)
    await bench.debug_read(ID)
    _, (_, data), winner = await meet(bench, (DUMP_PTR, True, 0), (False, DUMP_PTR))
    assert winner == APB and data == 0 and bench.ptr_resets == 3
    bench.set_status(dump_ptr=0x800)
    await bench.read(ID)
    (_, data), _, winner = await meet(bench, (DUMP_PTR, False), (True, DUMP_PTR, 0))
    assert winner == DEBUG and data == 0 and bench.ptr_resets == 4

    # the pointer is outside the parity
    await bench.cycles(4)
    assert bench.parity_events == 0


@cocotb.test()
async def dump_status_fields(dut):
    bench = await new_bench(dut)
    for step in range(24):
        busy, hung, sequence = step & 1, (step >> 1) & 1, random.getrandbits(8)
        bench.set_status(dump_busy=busy, dump_hung=hung, dump_next_seq=sequence)
        expected = busy | hung << 1 | sequence << 8
        assert await bench.read(DUMP_STATUS) == (expected, 0)
        assert await bench.debug_read(DUMP_STATUS) == (expected, 0)
    for sequence in (0x01, 0x80, 0xFF):
        bench.set_status(dump_busy=0, dump_hung=0, dump_next_seq=sequence)
        assert await bench.read(DUMP_STATUS) == (sequence << 8, 0)


@cocotb.test()
async def dump_boot_load(dut):
    bench = await new_bench(dut)
    model = bench.model
    bench.set_session(SESSION_BOOT)
    bench.set_status(dump_ptr=0x300)

    # the configuration of an image with a dump buffer record
    dump = {"base": 0x12345680, "size": 0x00100000, "limit": rec.MAX_DUMP_LIMIT, "timeout": 0xBEEF}
    result = image.boot(image.build_image({"budget": 0x0AB}, [image.dump_buffer_record(**dump)]))
    assert result.valid
    await bench.boot_load(result.config, result.dump)
    await bench.cycles(2)
    assert bench.ptr_resets == 1
    assert await bench.read(DUMP_BASE) == (0x12345680, 0)
    assert await bench.read(DUMP_SIZE) == (0x00100000, 0)
    assert await bench.read(DUMP_LIMIT) == (rec.MAX_DUMP_LIMIT, 0)
    assert await bench.read(DUMP_TIMEOUT) == (0xBEEF, 0)
    assert await bench.read(DUMP_PTR) == (0, 0)
    assert await bench.read(BUDGET) == (0x0AB, 0)
    assert model.dump == dump

    # a boot load without a dump buffer record carries the reset values
    result = image.boot(image.build_image({"budget": 0x0CD}, []))
    await bench.boot_load(result.config, result.dump)
    await bench.cycles(2)
    assert bench.ptr_resets == 2
    for address, value in ((DUMP_BASE, 0), (DUMP_SIZE, 0), (DUMP_LIMIT, 0), (DUMP_TIMEOUT, 0x400)):
        assert await bench.read(address) == (value, 0)
    await bench.cycles(4)
    assert bench.parity_events == 0


async def upset_dump(bench, field, bit):
    """Flip one stored dump register bit, as an upset would, in the design and the model."""
    dut = bench.dut
    # just after the falling edge, once the monitor has checked this cycle's outputs
    await FallingEdge(dut.i_clk)
    await Timer(1, unit="ps")
    lsb = rec.DUMP_CONFIG_LAYOUT.fields[field][0]
    dut.dump_r.value = int(dut.dump_r.value) ^ (1 << (lsb + bit))
    bench.model.dump[field] ^= 1 << bit
    # the stored state after the last edge is the upset one
    bench.model.mismatch_history[-1] = bench.model.mismatch()


@cocotb.test()
async def dump_parity(dut):
    bench = await new_bench(dut)
    model = bench.model
    bench.set_session(SESSION_IDLE)
    await bench.unlock()

    # writes of every dump field keep the stored bit right
    for address, value in ((DUMP_BASE, 0x80), (DUMP_SIZE, 0x180), (DUMP_LIMIT, 0x7), (DUMP_TIMEOUT, 0x1)):
        assert await bench.write(address, value) == 0
    await bench.cycles(4)
    assert bench.parity_events == 0 and not model.mismatch()

    # injection, then a dump register write recomputes the bit
    assert await bench.write(PARITY_INJECT, 1) == 0
    await bench.cycles(4)
    assert bench.parity_events == 1 and model.mismatch()
    assert await bench.write(DUMP_PTR, 0) == 0
    await bench.cycles(4)
    assert model.mismatch()
    assert await bench.write(DUMP_TIMEOUT, 0x2) == 0
    await bench.cycles(4)
    assert not model.mismatch()

    # an upset of any dump field is caught, and a refused write leaves it standing
    events = bench.parity_events
    for field, bit in (("base", 31), ("size", 7), ("limit", 20), ("timeout", 0), ("timeout", 15)):
        await upset_dump(bench, field, bit)
        await bench.cycles(5)
        events += 1
        assert bench.parity_events == events and model.mismatch()
        assert await bench.write(DUMP_LIMIT, rec.MAX_DUMP_LIMIT + 1) == 1
        await bench.cycles(4)
        assert model.mismatch()
        assert await bench.write(DUMP_LIMIT, 0x10) == 0
        await bench.cycles(4)
        assert not model.mismatch()
    assert bench.parity_events == events


@cocotb.test()
async def fault_source_widths(dut):
    bench = await new_bench(dut)
    model = bench.model
    bench.set_session(SESSION_IDLE)
    await bench.unlock()

    # FAULT_CLASS1 holds the classes of sources 16 and 17
    assert await bench.read(FAULT_CLASS1) == (0x5, 0)
    assert await bench.write(FAULT_CLASS1, 0xFFFFFFFE) == 0
    assert await bench.read(FAULT_CLASS1) == (0xE, 0)
    assert await bench.debug_write(FAULT_CLASS1, 0x8) == 0
    assert await bench.debug_read(FAULT_CLASS1) == (0x8, 0)

    # FAULT_IRQ_EN and FAULT_STATUS take 18 sources
    assert await bench.write(FAULT_IRQ_EN, 0xFFFFFFFF) == 0
    assert await bench.read(FAULT_IRQ_EN) == (0x6003FFFF, 0)
    assert await bench.write(FAULT_IRQ_EN, 1 << 17) == 0
    assert await bench.read(FAULT_IRQ_EN) == (1 << 17, 0)
    bench.set_status(fault_status=0x3FFFF, inject_status=0)
    assert await bench.read(FAULT_STATUS) == (0x3FFFF, 0)
    await bench.debug_read(ID)
    _, (_, data), winner = await meet(bench, (FAULT_STATUS, True, 1 << 17), (False, FAULT_STATUS))
    assert winner == APB and data == 0x1FFFF
    await bench.cycles(4)
    assert bench.parity_events == 0
