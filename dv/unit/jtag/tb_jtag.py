import os
import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import Event, FallingEdge, First, RisingEdge, Timer
from cocotb.utils import get_sim_time

from env.jtag import JtagDriver
from model import debug
from model import tap as tapmodel
from model.tap import (
    BYPASS,
    CAPTURE_DR,
    CAPTURE_IR,
    DBG_ACCESS,
    DBG_CTRL,
    EXIT1_DR,
    EXIT1_IR,
    EXIT2_DR,
    EXIT2_IR,
    IDCODE,
    IDLE,
    PAUSE_DR,
    PAUSE_IR,
    RESET,
    SELECT_DR,
    SELECT_IR,
    SHIFT_DR,
    SHIFT_IR,
    UPDATE_DR,
    UPDATE_IR,
)

CORE_PERIOD_PS = 2_500
TCK_NS = 20.0
SLOW_TCK_NS = 200.0
IDCODE_VALUE = int(os.environ.get("JTAG_IDCODE", str(tapmodel.IDCODE_DEFAULT)), 0)
ACCESS_W = debug.ACCESS_W
CTRL_W = debug.CTRL_W
READ = debug.OP_READ
WRITE = debug.OP_WRITE
NONE = debug.STATUS_NONE
DONE = debug.STATUS_DONE
ERROR = debug.STATUS_ERROR
BUSY = debug.STATUS_BUSY
DISABLED = debug.STATUS_DISABLED
RESET_STATUS = debug.STATUS_RESET
SETTLE_EDGES = 12


def status_text(result):
    status, data = result
    name = debug.STATUS_NAMES[status] if status < len(debug.STATUS_NAMES) else f"code {status}"
    return f"{name} data {data:#010x}"


class Request:
    """An Update-DR of DBG_ACCESS with operation read or write."""

    def __init__(self, op, address, data):
        self.op = op
        self.address = address
        self.data = data
        self.payload = (op == WRITE, address, data)

    def __repr__(self):
        kind = "write" if self.op == WRITE else "read"
        return f"{kind} {self.address:#05x} data {self.data:#010x}"


class Access:
    """An access presented on the debug port."""

    def __init__(self, payload, time, taken):
        self.payload = payload
        self.time = time
        self.taken = taken
        self.answer = None
        self.answer_time = None

    def result(self):
        """DBG_ACCESS capture that the answer gives."""
        error, data = self.answer
        return (ERROR, 0) if error else (DONE, data)


class Bench:
    """Pin-level debugger on the TAP, and the register block played on the debug port."""

    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.rng = random.Random(f"{cocotb.RANDOM_SEED}:{name}")
        self.jtag = JtagDriver(dut, TCK_NS, IDCODE_VALUE)
        self.failures = []
        self.monitor_errors = []
        self.requests = []
        self.payloads = set()
        self.accesses = []
        self.presented = Counter()
        self.planned = {}
        self.latency = None
        self.error_rate = 0.15
        self.last_data = 0
        self.reset_left = 0
        self.core_in_reset = True
        self.reset_start = None
        self.wake = Event()
        self.activity = Event()
        self.clock = None
        self.core_running = False
        self.phases = Counter()

    # clocks, resets and the register block
    async def start(self):
        dut = self.dut
        # Written before the first evaluation, so that no clock sees an edge from its random
        # initial value. TRST is pulsed high at 1 ns and falls again, because the
        # asynchronous reset of the TAP acts on that edge in simulation, not on a level
        # held from time 0.
        dut.i_clk.value = Immediate(0)
        dut.i_rst_n.value = Immediate(0)
        dut.i_trst_n.value = Immediate(0)
        dut.i_tck.value = Immediate(0)
        dut.i_tms.value = Immediate(1)
        dut.i_tdi.value = Immediate(0)
        dut.i_dbg_en.value = Immediate(1)
        dut.i_dbg_ready.value = Immediate(0)
        dut.i_dbg_response.value = Immediate(0)
        await Timer(1, "ns")
        dut.i_trst_n.value = 1
        await Timer(1, "ns")
        self.jtag.assert_trst()
        await Timer(1, "ns")
        self.resume_core()
        self.reset_left = 4
        cocotb.start_soon(self.serve())
        while self.reset_left or self.core_in_reset:
            await FallingEdge(dut.i_clk)
        await Timer(20, "ns")
        self.jtag.release_trst()
        await self.shift_phase()

    def resume_core(self):
        self.clock = Clock(self.dut.i_clk, CORE_PERIOD_PS, unit="ps", impl="gpi")
        self.clock.start(start_high=False)
        self.core_running = True

    async def pause_core(self):
        """Stops i_clk low just after a falling edge."""
        await FallingEdge(self.dut.i_clk)
        self.clock.stop()
        self.core_running = False

    def core_reset(self, cycles):
        """i_rst_n low for the given number of cycles from the next falling edge."""
        self.reset_left = cycles
        self.wake.set()

    async def core_reset_done(self):
        while self.reset_left or self.core_in_reset:
            await FallingEdge(self.dut.i_clk)

    def monitor_error(self, text):
        self.monitor_errors.append(f"{get_sim_time('ns'):.3f} ns: {text}")

    def request_value(self):
        return debug.unpack_request(int(self.dut.o_dbg_request.value))

    def answer(self, access):
        write, address, data = access.payload
        planned = self.planned.pop(access.payload, None)
        if planned is not None:
            error = planned
        else:
            error = self.rng.random() < self.error_rate
        if error:
            return True, self.rng.getrandbits(32) | 1
        if write:
            return False, 0
        value = self.rng.getrandbits(32)
        while value in (0, self.last_data):
            value = self.rng.getrandbits(32)
        self.last_data = value
        return False, value

    async def serve(self):
        dut = self.dut
        waiting = None
        cycles_left = 0
        answered = False
        while True:
            quiet = (waiting is None and not answered and not self.reset_left and not self.core_in_reset)
            if quiet and not int(dut.o_dbg_valid.value):
                self.wake.clear()
                await First(RisingEdge(dut.o_dbg_valid), self.wake.wait())
            await FallingEdge(dut.i_clk)
            in_reset = self.reset_left > 0
            if in_reset:
                self.reset_left -= 1
                if not self.core_in_reset:
                    self.reset_start = get_sim_time("ps")
            dut.i_rst_n.value = 0 if in_reset else 1
            now = get_sim_time("ps")
            valid = int(dut.o_dbg_valid.value)

            # handshake rules
            if valid and self.core_in_reset:
                self.monitor_error("o_dbg_valid high while the core is in reset")
            if valid and answered:
                self.monitor_error("o_dbg_valid high in the cycle after i_dbg_ready")
            if waiting is not None:
                if not valid:
                    self.monitor_error(f"o_dbg_valid fell before i_dbg_ready ({waiting.payload})")
                elif self.request_value() != waiting.payload:
                    self.monitor_error(f"o_dbg_request changed from {waiting.payload} to {self.request_value()}")

            # a new access
            fresh = valid and waiting is None and not answered and not self.core_in_reset
            if fresh:
                access = Access(self.request_value(), now, taken=not in_reset)
                self.accesses.append(access)
                self.presented[access.payload] += 1
                if access.payload not in self.payloads:
                    self.monitor_error(f"access {access.payload} presented that no update started")
                elif self.presented[access.payload] > 1:
                    self.monitor_error(f"access {access.payload} presented {self.presented[access.payload]} times")
                waiting = access
                cycles_left = self.latency or self.rng.choice((1, 2))
                self.activity.set()

            # the register block answers one or two cycles after the access is presented
            ready = 0
            response = self.rng.getrandbits(33)
            if in_reset or self.core_in_reset:
                waiting = None
            elif waiting is not None and not fresh:
                cycles_left -= 1
                if cycles_left == 0:
                    waiting.answer = self.answer(waiting)
                    waiting.answer_time = now
                    ready = 1
                    response = debug.pack_response(*waiting.answer)
                    waiting = None
                    self.activity.set()
            dut.i_dbg_ready.value = ready
            dut.i_dbg_response.value = response
            answered = bool(ready)
            self.core_in_reset = in_reset

    async def wait_for(self, condition, limit_ns=2_000):
        """Waits for a change on the debug port that makes condition true; False after limit_ns."""
        deadline = get_sim_time("ps") + limit_ns * 1000
        while not condition():
            left = deadline - get_sim_time("ps")
            if left <= 0:
                return False
            self.activity.clear()
            await First(self.activity.wait(), Timer(left, "ps", round_mode="round"))
        return True

    async def shift_phase(self):
        """TCK held low for a random part of a core cycle, to move its edges against i_clk."""
        await Timer(self.rng.randrange(1, CORE_PERIOD_PS), "ps")

    # checks
    def expect(self, condition, text):
        if not condition:
            self.failures.append(f"{get_sim_time('ns'):.3f} ns: {text}")
            cocotb.log.error(text)
        return condition

    def finish(self):
        errors = self.failures + self.monitor_errors + self.jtag.errors
        for text in errors[:40]:
            cocotb.log.error(text)
        assert not errors, f"{len(errors)} failures, first: {errors[0]}"

    def accesses_of(self, request):
        return [access for access in self.accesses if access.payload == request.payload]

    # debugger operations
    def new_request(self, op=None, address=None):
        rng = self.rng
        while True:
            kind = op or rng.choice((READ, READ, WRITE))
            where = rng.getrandbits(12) if address is None else address
            request = Request(kind, where, rng.getrandbits(32))
            if request.payload not in self.payloads:
                break
        self.payloads.add(request.payload)
        self.requests.append(request)
        return request

    def plan_answer(self, request, previous=None):
        """Error or not, so that the result differs from the previous one and a stale
        result would show."""
        error = self.rng.random() < self.error_rate
        if previous is not None and previous[0] != DONE:
            error = False
        if request.op == WRITE and previous == (DONE, 0):
            error = True
        if error and previous == (ERROR, 0):
            error = False
        self.planned[request.payload] = error
        return error

    def none_update(self):
        """An update value with operation none or 3 and random other fields."""
        op = self.rng.choice((debug.OP_NONE, debug.OP_RESERVED))
        return debug.pack_access(op, self.rng.getrandbits(12), self.rng.getrandbits(32))

    async def select(self, instruction):
        if self.jtag.tap.instruction != instruction or self.jtag.state == RESET:
            captured = await self.jtag.ir_scan(instruction)
            self.expect(captured == tapmodel.IR_CAPTURE, f"IR captured {captured:05b}")

    def access_capture(self, captured):
        try:
            return debug.unpack_access_capture(captured)
        except ValueError as error:
            self.expect(False, str(error))
            return debug.ACCESS_CAPTURE_LAYOUT.get(captured, "status"), debug.ACCESS_CAPTURE_LAYOUT.get(
                captured, "data")

    async def access_scan(self, value, end=IDLE):
        await self.select(DBG_ACCESS)
        captured = await self.jtag.dr_scan(value, ACCESS_W, end)
        return self.access_capture(captured)

    async def start_access(self, request, end=UPDATE_DR):
        """Shifts the request in and stops in Update-DR (or goes on to end); returns the capture
        that the scan made."""
        value = debug.pack_access(request.op, request.address, request.data)
        return await self.access_scan(value, end)

    async def result(self, idle_edges):
        """Capture of DBG_ACCESS after idle_edges edges in Run-Test/Idle from Update-DR."""
        captured = await self.jtag.scan_after_update(self.none_update(), ACCESS_W, idle_edges)
        return self.access_capture(captured)

    async def ctrl(self, clear=False):
        """DBG_CTRL scan; returns (sticky busy, outstanding). The update sets bit 31 to clear,
        with random ignored bits."""
        await self.select(DBG_CTRL)
        value = self.rng.getrandbits(CTRL_W) & ~(1 << debug.CTRL_CLEAR_BIT)
        value |= int(clear) << debug.CTRL_CLEAR_BIT
        fields = debug.unpack_ctrl(await self.jtag.dr_scan(value, CTRL_W))
        self.expect(fields["version"] == debug.DEBUG_VERSION, f"DBG_CTRL version {fields['version']}")
        self.expect(fields["length"] == ACCESS_W, f"DBG_CTRL length {fields['length']}")
        self.expect(fields["reserved"] == 0, f"DBG_CTRL reserved bits {fields['reserved']:#x}")
        return fields["sticky_busy"], fields["outstanding"]

    async def clean(self):
        """Settle, then check that sticky busy is clear and no access is outstanding; clear
        them with a TMS reset if not, so that later checks start from a known state."""
        await self.jtag.idle(SETTLE_EDGES)
        sticky, outstanding = await self.ctrl()
        if not self.expect((sticky, outstanding) == (0, 0),
                           f"DBG_CTRL sticky busy {sticky}, outstanding {outstanding} when idle"):
            await self.jtag.tms_reset()
            await self.jtag.idle(SETTLE_EDGES)

    async def settle(self, edges=SETTLE_EDGES):
        """Idle edges with the core clock running, so that every handshake ends."""
        if not self.core_running:
            self.resume_core()
        await self.jtag.goto(IDLE)
        await self.jtag.idle(edges)

    async def idle_until(self, done):
        while not done():
            await self.jtag.clock(0)

    async def checked_access(self, request, idle_edges=4, previous=None, strict_from=4):
        """An access from Run-Test/Idle with its result captured after idle_edges; returns the
        capture, which must be the answer (or busy below 4 edges)."""
        self.plan_answer(request, previous)
        await self.start_access(request)
        captured = await self.result(idle_edges)
        accesses = self.accesses_of(request)
        if not self.expect(len(accesses) == 1, f"{request}: presented {len(accesses)} times"):
            return captured
        if not self.expect(await self.wait_for(lambda: accesses[0].answer is not None),
                           f"{request}: never answered"):
            return captured
        expected = accesses[0].result()
        if idle_edges >= strict_from:
            self.expect(captured == expected, f"{request} after {idle_edges} idle edges: captured "
                        f"{status_text(captured)}, expected {status_text(expected)}")
        else:
            self.expect(captured in (expected, (BUSY, 0)), f"{request} after {idle_edges} idle edges: "
                        f"captured {status_text(captured)}, expected {status_text(expected)} or busy")
        return captured


async def new_bench(dut, name):
    bench = Bench(dut, name)
    await bench.start()
    return bench


def check_plan_sequence(tap, prefix, dr_first):
    """TMS and TDI from a state: the prefix, then an instruction scan that loads BYPASS and
    a BYPASS scan (after a scan of the present data register when dr_first)."""
    model = tap.copy()
    tms = []
    tdi = []

    def go(state):
        bits = tapmodel.path(model.state, state)
        for bit in bits:
            model.step(bit, 0)
        tms.extend(bits)
        tdi.extend([0] * len(bits))

    def shift(values):
        for index, value in enumerate(values):
            last = int(index == len(values) - 1)
            model.step(last, value)
            tms.append(last)
            tdi.append(value)

    for bit in prefix:
        model.step(bit, 0)
        tms.append(bit)
        tdi.append(0)
    if dr_first:
        go(SHIFT_DR)
        shift((1, 0, 1, 1))
    go(SHIFT_IR)
    shift((0, 1, 1, 1, 1, 1))
    go(SHIFT_DR)
    shift((1, 0, 1, 1))
    go(IDLE)
    return tms, tdi


# For every state and TMS value: the preparation and the experiments that together tell the
# state reached apart from every other one (checked against the model when the test runs).
# Preparations: "plain" loads the instruction; "payload" also shifts a whole register of
# data (an access for DBG_ACCESS) and stops in Exit1-DR; "irshift" shifts ten bits through
# the instruction register and stops in Exit1-IR. Experiments are (TMS prefix, dr_first).
TRANSITION_PLAN = {
    (RESET, 0): (("plain", IDCODE), [((), False)]),
    (RESET, 1): (("plain", BYPASS), [((0, 1, 0, 0), False), ((1,), False)]),
    (IDLE, 0): (("plain", BYPASS), [((), False)]),
    (IDLE, 1): (("plain", BYPASS), [((), False)]),
    (SELECT_DR, 0): (("plain", BYPASS), [((1, 0, 1, 0), False)]),
    (SELECT_DR, 1): (("plain", BYPASS), [((), False)]),
    (CAPTURE_DR, 0): (("plain", BYPASS), [((), False)]),
    (CAPTURE_DR, 1): (("plain", BYPASS), [((0, 1, 0), False), ((), False)]),
    (tapmodel.SHIFT_DR, 0): (("plain", BYPASS), [((), False)]),
    (tapmodel.SHIFT_DR, 1): (("plain", BYPASS), [((0, 1, 0), False), ((), False)]),
    (EXIT1_DR, 0): (("plain", BYPASS), [((1, 0), False)]),
    (EXIT1_DR, 1): (("plain", BYPASS), [((), False)]),
    (PAUSE_DR, 0): (("plain", BYPASS), [((1, 0), False)]),
    (PAUSE_DR, 1): (("payload", DBG_ACCESS), [((0, 0), False)]),
    (EXIT2_DR, 0): (("plain", BYPASS), [((), False)]),
    (EXIT2_DR, 1): (("plain", BYPASS), [((), False)]),
    (UPDATE_DR, 0): (("plain", BYPASS), [((), False)]),
    (UPDATE_DR, 1): (("plain", BYPASS), [((), False)]),
    (SELECT_IR, 0): (("plain", BYPASS), [((1,), False)]),
    (SELECT_IR, 1): (("plain", BYPASS), [((0, 1, 0, 0), False), ((1,), False)]),
    (CAPTURE_IR, 0): (("payload", DBG_ACCESS), [((), False)]),
    (CAPTURE_IR, 1): (("plain", BYPASS), [((0, 0), True), ((1,), False)]),
    (SHIFT_IR, 0): (("payload", DBG_ACCESS), [((), False)]),
    (SHIFT_IR, 1): (("payload", DBG_ACCESS), [((), False), ((1,), False)]),
    (EXIT1_IR, 0): (("payload", DBG_ACCESS), [((), False)]),
    (EXIT1_IR, 1): (("irshift", DBG_ACCESS), [((), True)]),
    (PAUSE_IR, 0): (("payload", DBG_ACCESS), [((), False)]),
    (PAUSE_IR, 1): (("irshift", BYPASS), [((0, 0, 0), True)]),
    (EXIT2_IR, 0): (("payload", DBG_ACCESS), [((), False)]),
    (EXIT2_IR, 1): (("irshift", DBG_ACCESS), [((), True)]),
    (UPDATE_IR, 0): (("plain", BYPASS), [((), False)]),
    (UPDATE_IR, 1): (("plain", BYPASS), [((), False)]),
}

IRSHIFT_BITS = (1, 0, 0, 0, 0, 1, 1, 0, 1, 0)


async def prepare(bench, context, state):
    """From Test-Logic-Reset, the preparation of a context, then the shortest path to state."""
    jtag = bench.jtag
    kind, instruction = context
    await bench.select(instruction)
    if kind == "payload":
        await jtag.goto(SHIFT_DR)
        if instruction == DBG_ACCESS:
            # the operation stays read or write after a shift of two bits
            request = bench.new_request(READ, (bench.rng.getrandbits(10) << 2) | 0b10)
            bits = debug.pack_access(request.op, request.address, request.data)
        else:
            bits = bench.rng.getrandbits(46)
        length = tapmodel.DR_LENGTH.get(instruction, 3)
        for index in range(length):
            await jtag.clock(int(index == length - 1), bits >> index & 1)
    elif kind == "irshift":
        await jtag.goto(SHIFT_IR)
        for index, value in enumerate(IRSHIFT_BITS):
            await jtag.clock(int(index == len(IRSHIFT_BITS) - 1), value)
    await jtag.goto(state)


def register_events(bench, updates):
    """Requests for the accesses that a list of model updates starts."""
    events = []
    for update in updates:
        event = tapmodel.access_event(update)
        if event is None:
            continue
        if event != "unknown":
            bench.payloads.add(event)
        events.append(event)
    return events


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def tap_transitions(dut):
    """Every TAP state and TMS value, told apart by what the pins show."""
    bench = await new_bench(dut, "tap_transitions")
    jtag = bench.jtag
    for (state, tms), (context, experiments) in TRANSITION_PLAN.items():
        target = tapmodel.NEXT[state][tms]
        left = set(tapmodel.STATES) - {target}
        for prefix, dr_first in experiments:
            await jtag.tms_reset()
            first_update = len(jtag.tap.updates)
            first_access = len(bench.accesses)
            await prepare(bench, context, state)
            bench.expect(jtag.state == state, f"preparation ends in {jtag.state}")
            before = jtag.tap.copy()
            model = before.copy()
            model.step(tms, 0)
            tms_bits, tdi_bits = check_plan_sequence(model, prefix, dr_first)
            left &= set(tapmodel.confusable(model, tms_bits, tdi_bits))
            ahead = model.copy()
            for bit, value in zip(tms_bits, tdi_bits):
                ahead.step(bit, value)
            register_events(bench, ahead.updates[len(before.updates):])
            await jtag.clock(tms)
            await jtag.run(tms_bits, tdi_bits)
            await bench.settle()

            # every access the model starts is presented, once and in order
            events = register_events(bench, jtag.tap.updates[first_update:])
            bench.expect("unknown" not in events, f"{state}, TMS {tms}: an update with unknown operation")
            seen = [access.payload for access in bench.accesses[first_access:]]
            bench.expect(seen == events, f"{state}, TMS {tms} to {target}: accesses {seen}, expected {events}")
        bench.expect(not left, f"{state}, TMS {tms}: the plan does not tell {target} from {sorted(left)}")
    bench.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def tap_registers(dut):
    """IDCODE after every kind of TAP reset from every state, BYPASS on every other code,
    register lengths and the DBG_CTRL and DBG_ACCESS captures out of reset."""
    bench = await new_bench(dut, "tap_registers")
    jtag = bench.jtag
    rng = bench.rng

    # IDCODE after TRST and after five TMS-high edges from every state
    for state in tapmodel.STATES:
        for reset in ("tms", "trst"):
            await jtag.tms_reset()
            await bench.select(BYPASS)
            await jtag.goto(state)
            if reset == "tms":
                await jtag.tms_reset()
            else:
                await jtag.trst(rng.randrange(2, 40))
            bench.expect(jtag.tap.instruction == IDCODE, "model instruction")
            bits = rng.getrandbits(40)
            captured = await jtag.dr_scan(bits, 40)
            bench.expect(captured & 0xFFFFFFFF == IDCODE_VALUE,
                         f"IDCODE after {reset} reset from {state}: {captured & 0xFFFFFFFF:#010x}")
            bench.expect(captured >> 32 == bits & 0xFF, "IDCODE register is not 32 bits long")

    # every code but IDCODE, DBG_CTRL and DBG_ACCESS is a one-bit register capturing 0
    for code in range(1 << tapmodel.IR_LENGTH):
        if code in (IDCODE, DBG_CTRL, DBG_ACCESS):
            continue
        await bench.select(code)
        bits = rng.getrandbits(16)
        captured = await jtag.dr_scan(bits, 16)
        bench.expect(captured == (bits << 1) & 0xFFFF, f"code {code:05b}: shifted {bits:#06x}, out {captured:#06x}")

    # the instruction register is five bits long and captures 00001
    await jtag.goto(SHIFT_IR)
    bits = rng.getrandbits(5) | (DBG_CTRL << 5)
    out = 0
    for index in range(10):
        out |= await jtag.clock(int(index == 9), bits >> index & 1) << index
    bench.expect(out == tapmodel.IR_CAPTURE | (bits & 0x1F) << 5, f"IR shift of {bits:#x} gave {out:#x}")
    await jtag.goto(IDLE)
    bench.expect(jtag.tap.instruction == DBG_CTRL, "model instruction")

    # DBG_CTRL: fixed fields, 32 bits
    bits = rng.getrandbits(CTRL_W + 8)
    captured = await jtag.dr_scan(bits, CTRL_W + 8)
    bench.expect(captured & 0xFFFFFFFF == debug.pack_ctrl_capture(0, 0), f"DBG_CTRL captured {captured:#x}")
    bench.expect(captured >> CTRL_W == bits & 0xFF, "DBG_CTRL is not 32 bits long")
    sticky, outstanding = await bench.ctrl()
    bench.expect((sticky, outstanding) == (0, 0), "DBG_CTRL status out of reset")

    # DBG_ACCESS: status none out of reset, 46 bits; the update bits keep operation none
    await bench.select(DBG_ACCESS)
    tail = rng.getrandbits(8)
    value = (rng.getrandbits(ACCESS_W) << 8 | tail) & ~(0b11 << 8)
    first = len(bench.accesses)
    captured = await jtag.dr_scan(value, ACCESS_W + 8)
    bench.expect(captured & ((1 << ACCESS_W) - 1) == debug.pack_access_capture(NONE),
                 f"DBG_ACCESS captured {captured & ((1 << ACCESS_W) - 1):#x} out of reset")
    bench.expect(captured >> ACCESS_W == value & 0xFF, "DBG_ACCESS is not 46 bits long")
    await bench.settle()
    bench.expect(len(bench.accesses) == first, "an update with operation none started an access")

    # an update without a shift starts nothing
    await jtag.goto(CAPTURE_DR)
    await jtag.goto(UPDATE_DR)
    await bench.settle()
    bench.expect(len(bench.accesses) == first, "an Update-DR without a shift started an access")
    bench.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def idle_counts(dut):
    """Every count of Run-Test/Idle edges from 0 to 4 between the update and the capture."""
    bench = await new_bench(dut, "idle_counts")
    rng = bench.rng
    previous = None
    for round_ in range(4):
        for latency in (1, 2, None):
            for idle_edges in range(5):
                bench.latency = latency
                await bench.shift_phase()
                request = bench.new_request()
                captured = await bench.checked_access(request, idle_edges, previous)
                accesses = bench.accesses_of(request)
                expected = accesses[0].result() if len(accesses) == 1 else None
                bench.expect(captured != previous or captured == expected,
                             f"{request}: captured the result of the earlier access")
                sticky, outstanding = await bench.ctrl()
                busy = captured == (BUSY, 0)
                bench.expect(sticky == int(busy), f"{request}: sticky busy {sticky} after capturing "
                             f"{status_text(captured)}")
                bench.expect(outstanding == 0, f"{request}: still outstanding long after the access")
                if sticky:
                    await bench.ctrl(clear=True)
                    sticky, _ = await bench.ctrl()
                    bench.expect(sticky == 0, "sticky busy not cleared by DBG_CTRL bit 31")
                    captured = await bench.access_scan(bench.none_update())
                    bench.expect(captured == expected, f"{request}: after clearing sticky busy captured "
                                 f"{status_text(captured)}, expected {status_text(expected)}")
                previous = expected
                if rng.random() < 0.3:
                    await bench.jtag.idle(rng.randrange(1, 4))
    bench.latency = None
    bench.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def sticky_busy(dut):
    """Busy captures, refused updates and their sticky bit."""
    bench = await new_bench(dut, "sticky_busy")
    jtag = bench.jtag

    # a capture while the result is pending: busy, and sticky busy refuses updates
    for _ in range(3):
        await bench.clean()
        first = bench.new_request()
        bench.plan_answer(first)
        await bench.start_access(first)
        await jtag.rise(0)
        await bench.pause_core()
        await jtag.fall()
        await jtag.idle(bench.rng.randrange(0, 8))
        captured = await bench.access_scan(bench.none_update())
        bench.expect(captured == (BUSY, 0), f"pending access captured {status_text(captured)}")
        bench.resume_core()
        await bench.settle()
        accesses = bench.accesses_of(first)
        bench.expect(len(accesses) == 1, f"{first}: presented {len(accesses)} times")
        sticky, outstanding = await bench.ctrl()
        bench.expect((sticky, outstanding) == (1, 0), f"after a busy capture: sticky {sticky}, "
                     f"outstanding {outstanding}")
        refused = bench.new_request()
        captured = await bench.start_access(refused, end=IDLE)
        bench.expect(captured == (BUSY, 0), f"capture with sticky busy set: {status_text(captured)}")
        await bench.settle()
        bench.expect(not bench.accesses_of(refused), f"{refused} performed while sticky busy was set")
        captured = await bench.access_scan(bench.none_update())
        bench.expect(captured == (BUSY, 0), f"second capture with sticky busy set: {status_text(captured)}")
        sticky, _ = await bench.ctrl(clear=True)
        bench.expect(sticky == 1, "sticky busy lost before it was cleared")
        sticky, _ = await bench.ctrl()
        bench.expect(sticky == 0, "sticky busy not cleared")
        if accesses and accesses[0].answer:
            captured = await bench.access_scan(bench.none_update())
            bench.expect(captured == accesses[0].result(), f"{first} after clearing sticky busy: "
                         f"{status_text(captured)}, expected {status_text(accesses[0].result())}")
        await bench.checked_access(bench.new_request())

    # an update while an access is outstanding but not pending (its answer dropped by a
    # tck reset while the acknowledge is still high) is refused and sets sticky busy
    for _ in range(3):
        await bench.clean()
        first = bench.new_request()
        await bench.start_access(first)
        await jtag.clock(0)
        await bench.wait_for(lambda: any(access.answer for access in bench.accesses_of(first)))
        for _ in range(3):
            await FallingEdge(dut.i_clk)
        await bench.pause_core()
        await jtag.trst(bench.rng.randrange(2, 20))
        second = bench.new_request()
        captured = await bench.start_access(second, end=IDLE)
        bench.expect(captured == (NONE, 0), f"capture after TRST: {status_text(captured)}")
        sticky, outstanding = await bench.ctrl()
        bench.expect((sticky, outstanding) == (1, 1), f"update while outstanding: sticky {sticky}, "
                     f"outstanding {outstanding}")
        bench.resume_core()
        await bench.settle()
        bench.expect(not bench.accesses_of(second), f"{second} performed while {first} was outstanding")
        sticky, outstanding = await bench.ctrl(clear=True)
        bench.expect((sticky, outstanding) == (1, 0), f"after the acknowledge fell: sticky {sticky}, "
                     f"outstanding {outstanding}")
        captured = await bench.access_scan(bench.none_update())
        bench.expect(captured == (NONE, 0), f"capture after clearing: {status_text(captured)}")
        await bench.checked_access(bench.new_request())
    bench.finish()


# resets
async def follow_up(bench, allowed, label, busy_ok=False):
    """The first access after a reset, its scan started at once. Its capture gives the result
    of the struck access, one of allowed, or busy while that is still pending, in which case
    the update is refused and the result is read after clearing sticky busy."""
    request = bench.new_request()
    bench.plan_answer(request)
    captured = await bench.start_access(request)
    after = await bench.result(4)
    accesses = bench.accesses_of(request)
    if captured == (BUSY, 0):
        bench.expect(busy_ok, f"{label}: busy captured after the reset")
        bench.expect(not accesses, f"{label}: {request} performed although its scan captured busy")
        sticky, _ = await bench.ctrl(clear=True)
        bench.expect(sticky == 1, f"{label}: busy captured but sticky busy clear")
        await bench.settle()
        captured = await bench.access_scan(bench.none_update())
        bench.expect(captured in allowed, f"{label}: struck access ended as {status_text(captured)}, "
                     f"expected {' or '.join(status_text(result) for result in allowed)}")
        await bench.checked_access(bench.new_request())
        return captured
    bench.expect(captured in allowed, f"{label}: struck access ended as {status_text(captured)}, "
                 f"expected {' or '.join(status_text(result) for result in allowed)}")
    if bench.expect(len(accesses) == 1, f"{label}: first access after the reset ({request}) presented "
                    f"{len(accesses)} times"):
        await bench.wait_for(lambda: accesses[0].answer is not None)
        expected = accesses[0].result() if accesses[0].answer else None
        bench.expect(after == expected, f"{label}: first access after the reset captured "
                     f"{status_text(after)}, expected {expected and status_text(expected)}")
    await bench.settle()
    again = await bench.access_scan(bench.none_update())
    bench.expect(again == after, f"{label}: result changed from {status_text(after)} to {status_text(again)} "
                 "without an access")
    return captured


def struck(bench, request, mode, strike_time):
    """Presentations of the struck access: at most one, with its own payload (checked by
    the monitor). Counts the phase that the reset found on the core side."""
    accesses = bench.accesses_of(request)
    bench.expect(len(accesses) <= 1, f"{request}: presented {len(accesses)} times")
    access = accesses[0] if accesses else None
    if access is None or access.time > strike_time:
        phase = "not presented"
    elif access.answer_time is None or access.answer_time > strike_time:
        phase = "presented"
    else:
        phase = "answered"
    bench.phases[mode, phase] += 1
    return access


def check_phases(bench, modes):
    for mode in modes:
        for phase in ("not presented", "presented", "answered"):
            bench.expect(bench.phases[mode, phase] > 0, f"no reset struck with TCK {mode} when the access was {phase}")


async def start_struck(bench, trigger):
    await bench.clean()
    await bench.shift_phase()
    bench.latency = 2 if trigger == "present" else None
    request = bench.new_request()
    bench.plan_answer(request)
    await bench.start_access(request)
    return request


async def wait_trigger(bench, request, trigger, update_time):
    """Returns when the struck access reaches the trigger: present (presented, answer due
    in the next cycle), answer (answered in the previous cycle), update (just after the
    update edge) or ("time", ps after the update edge)."""
    if trigger == "present":
        bench.expect(await bench.wait_for(lambda: bench.accesses_of(request)), f"{request} not presented")
    elif trigger == "answer":
        bench.expect(await bench.wait_for(lambda: any(access.answer for access in bench.accesses_of(request))),
                     f"{request} not answered")
    else:
        delay = bench.rng.randrange(1, CORE_PERIOD_PS) if trigger == "update" else trigger[1]
        wait = update_time + delay - get_sim_time("ps")
        if wait > 0:
            await Timer(wait, "ps")


def reset_triggers(bench, count, span_ps):
    triggers = ["update"] * 4 + ["present", "answer"]
    step = span_ps // count
    for index in range(count):
        triggers.append(("time", index * step + bench.rng.randrange(step)))
    return triggers


async def trst_strike(bench):
    """TRST while TCK runs: TMS goes high at the next falling edge and TRST is released
    within that low half."""
    jtag = bench.jtag
    jtag.assert_trst()
    falls = jtag.falls
    while jtag.falls == falls:
        await Timer(500, "ps")
    await Timer(bench.rng.randrange(0, 7_000), "ps")
    jtag.release_trst()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def reset_trst(dut):
    """TRST alone at every phase of an access, with TCK running and stopped."""
    bench = await new_bench(dut, "reset_trst")
    jtag = bench.jtag
    half = int(TCK_NS * 500)
    for mode in ("running", "stopped"):
        for trigger in reset_triggers(bench, 12 if mode == "running" else 8,
                                      8 * 2 * half if mode == "running" else 40_000):
            label = f"TRST, TCK {mode}, {trigger}"
            cocotb.log.info(label)
            request = await start_struck(bench, trigger)
            update_time = get_sim_time("ps") + half
            if mode == "running":
                stop = []
                runner = cocotb.start_soon(bench.idle_until(lambda: stop))
                await wait_trigger(bench, request, trigger, update_time)
                strike_time = get_sim_time("ps")
                await trst_strike(bench)
                stop.append(True)
                await runner
            else:
                # TCK held high after the update edge
                await jtag.rise(0)
                await wait_trigger(bench, request, trigger, update_time)
                strike_time = get_sim_time("ps")
                jtag.assert_trst()
                dut.i_tms.value = 1
                await Timer(bench.rng.randrange(1_000, 30_000), "ps")
                jtag.release_trst()
                await Timer(bench.rng.randrange(1, 20_000), "ps")
                await jtag.fall()
            struck(bench, request, mode, strike_time)
            await follow_up(bench, [(NONE, 0)], label)

    # TCK stopped after the result may have been taken, before the acknowledge is seen low
    for edges in range(1, 7):
        cocotb.log.info(f"TRST, TCK stopped {edges} edges after the update")
        request = await start_struck(bench, "edges")
        await jtag.clock(0)
        await jtag.idle(edges)
        await Timer(bench.rng.randrange(1_000, 30_000), "ps")
        strike_time = get_sim_time("ps")
        await jtag.trst(bench.rng.randrange(1, 30))
        struck(bench, request, "stopped", strike_time)
        await follow_up(bench, [(NONE, 0)], f"TRST, TCK stopped {edges} edges after the update")
    check_phases(bench, ("running", "stopped"))
    bench.latency = None
    bench.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def reset_tms(dut):
    """Test-Logic-Reset through TMS alone at every phase of an access."""
    bench = await new_bench(dut, "reset_tms")
    jtag = bench.jtag

    # TCK running: Test-Logic-Reset entered at edge 2 to 9 after the update edge
    for entry in range(2, 10):
        cocotb.log.info(f"TMS reset entered {entry} edges after the update")
        request = await start_struck(bench, "edges")
        await jtag.run([0] * (entry - 2) + [1] * 5)
        struck(bench, request, "running", jtag.reset_entry_time)
        await follow_up(bench, [(NONE, 0)], f"TMS reset entered {entry} edges after the update")

    # TCK stopped some edges after the update, then five TMS-high edges
    for edges in range(0, 6):
        cocotb.log.info(f"TMS reset after TCK stopped {edges} edges after the update")
        request = await start_struck(bench, "edges")
        await jtag.clock(0)
        await jtag.idle(edges)
        await Timer(bench.rng.randrange(1_000, 60_000), "ps")
        await jtag.tms_reset()
        struck(bench, request, "stopped", jtag.reset_entry_time)
        await follow_up(bench, [(NONE, 0)], f"TMS reset after TCK stopped {edges} edges after the update")

    # core clock held so that the reset finds the request not yet presented, presented
    # and not answered, or answered and not yet seen
    for trigger in ("update", "present", "answer") * 2:
        cocotb.log.info(f"TMS reset with the core clock held at {trigger}")
        request = await start_struck(bench, trigger)
        if trigger == "update":
            await jtag.rise(1)
            await bench.pause_core()
            await jtag.fall()
        else:
            stop = []
            runner = cocotb.start_soon(bench.idle_until(lambda: stop))
            await wait_trigger(bench, request, trigger, None)
            await bench.pause_core()
            stop.append(True)
            await runner
        presented = bool(bench.accesses_of(request))
        await jtag.tms_reset()
        await jtag.run([1] * bench.rng.randrange(0, 3))
        bench.resume_core()
        access = struck(bench, request, "held", jtag.reset_entry_time)
        if trigger == "update":
            bench.expect(not presented, f"{request} presented within a core cycle of the update")
        if trigger != "update":
            bench.expect(await bench.wait_for(lambda: access is not None and access.answer is not None),
                         f"TMS reset, core held at {trigger}: presented access not answered")
        await follow_up(bench, [(NONE, 0)], f"TMS reset with the core clock held at {trigger}")
    check_phases(bench, ("held",))
    bench.expect(bench.phases["running", "answered"] > 0, "no TMS reset with TCK running after the answer")
    bench.latency = None
    bench.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def reset_core(dut):
    """Core reset alone at every phase of an access, with TCK running and stopped."""
    bench = await new_bench(dut, "reset_core")
    jtag = bench.jtag
    rng = bench.rng
    half = int(TCK_NS * 500)
    cases = []
    for mode in ("running", "stopped"):
        for trigger in reset_triggers(bench, 12 if mode == "running" else 8,
                                      8 * 2 * half if mode == "running" else 40_000):
            cases.append((mode, trigger))
    cases += [("edges", edges) for edges in range(1, 7)]
    for mode, trigger in cases:
        label = f"core reset, TCK {mode}, {trigger}"
        cocotb.log.info(label)
        request = await start_struck(bench, trigger if mode != "edges" else "edges")
        update_time = get_sim_time("ps") + half
        stopped_since = None
        if mode == "running":
            stop = []
            runner = cocotb.start_soon(bench.idle_until(lambda: stop))
            await wait_trigger(bench, request, trigger, update_time)
            bench.core_reset(rng.randrange(1, 7))
            await bench.core_reset_done()
            stop.append(True)
            await runner
        elif mode == "edges":
            await jtag.clock(0)
            await jtag.idle(trigger)
            stopped_since = jtag.rise_time + half
            await Timer(rng.randrange(1_000, 30_000), "ps")
            bench.core_reset(rng.randrange(1, 7))
            await bench.core_reset_done()
            await Timer(rng.randrange(0, 20_000), "ps")
        else:
            # TCK held high after the update edge
            await jtag.rise(0)
            stopped_since = jtag.rise_time
            await wait_trigger(bench, request, trigger, update_time)
            bench.core_reset(rng.randrange(1, 7))
            await bench.core_reset_done()
            await Timer(rng.randrange(0, 20_000), "ps")
            await jtag.fall()

        # expected end of the struck access
        start = bench.reset_start
        access = struck(bench, request, "running" if mode == "running" else "stopped", start)
        if access is not None and access.time > start:
            bench.expect(False, f"{label}: {request} presented after the core reset")
        allowed = [(RESET_STATUS, 0)]
        if access is not None and access.answer is not None and access.answer_time < start:
            if stopped_since is None or access.answer_time < stopped_since:
                allowed.append(access.result())
        await follow_up(bench, allowed, label, busy_ok=True)
    check_phases(bench, ("running", "stopped"))
    bench.latency = None
    bench.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def sticky_tms_recovery(dut):
    """Sticky busy cleared by five TMS-high edges alone, from several states."""
    bench = await new_bench(dut, "sticky_tms_recovery")
    jtag = bench.jtag
    for state in (IDLE, SHIFT_DR, PAUSE_IR, UPDATE_DR, SELECT_IR):
        await bench.clean()
        request = bench.new_request()
        await bench.start_access(request)
        await jtag.rise(0)
        await bench.pause_core()
        await jtag.fall()
        captured = await bench.access_scan(bench.none_update())
        bench.expect(captured == (BUSY, 0), f"pending access captured {status_text(captured)}")
        bench.resume_core()
        await bench.settle()
        sticky, _ = await bench.ctrl()
        bench.expect(sticky == 1, "sticky busy not set by a busy capture")
        await jtag.goto(state)
        await jtag.tms_reset()
        sticky, outstanding = await bench.ctrl()
        bench.expect((sticky, outstanding) == (0, 0), f"after five TMS-high edges from {state}: sticky "
                     f"{sticky}, outstanding {outstanding}")
        captured = await bench.access_scan(bench.none_update())
        bench.expect(captured == (NONE, 0), f"after five TMS-high edges: captured {status_text(captured)}")
        await bench.checked_access(bench.new_request())
    bench.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def trst_first_edge(dut):
    """An instruction scan from the first TCK edge after TRST rises."""
    bench = await new_bench(dut, "trst_first_edge")
    jtag = bench.jtag
    rng = bench.rng
    cases = [(level, gap) for level in (0, 1) for gap in (2, 250, 1_000, 4_000, 9_000)]
    for level, gap in cases * 2:
        await bench.settle()
        instruction = rng.choice((DBG_CTRL, DBG_ACCESS, BYPASS, IDCODE, rng.getrandbits(5)))
        label = f"TRST released with TCK at {level}, first edge {gap} ps later, instruction {instruction:05b}"
        await jtag.goto(rng.choice(tapmodel.STATES))
        if level:
            await jtag.rise(rng.getrandbits(1))
        jtag.assert_trst()
        dut.i_tms.value = 1
        await Timer(rng.randrange(1_000, 30_000), "ps")
        jtag.release_trst()

        # the first edge after the release comes gap ps later; with TCK low, TMS falls one
        # picosecond after the release and that edge leaves Test-Logic-Reset
        if level:
            await jtag.fall(high_ns=gap / 1000)
            await jtag.clock(0)
        else:
            await Timer(1, "ps")
            await jtag.rise(0, low_ns=(gap - 1) / 1000)
            await jtag.fall()
        bench.expect(jtag.state == IDLE, "model state")
        await jtag.run([1, 1, 0, 0])
        captured = 0
        for index in range(tapmodel.IR_LENGTH):
            captured |= await jtag.clock(int(index == 4), instruction >> index & 1) << index
        await jtag.goto(IDLE)
        bench.expect(captured == tapmodel.IR_CAPTURE, f"{label}: IR captured {captured:05b}")

        # the data scan that follows uses the new instruction
        code = instruction if instruction in (IDCODE, DBG_CTRL, DBG_ACCESS) else BYPASS
        if code == DBG_ACCESS:
            request = bench.new_request()
            bench.plan_answer(request)
            captured = await bench.start_access(request)
            bench.expect(captured == (NONE, 0), f"{label}: DBG_ACCESS captured {status_text(captured)}")
            after = await bench.result(4)
            accesses = bench.accesses_of(request)
            if bench.expect(len(accesses) == 1, f"{label}: {request} presented {len(accesses)} times"):
                bench.expect(after == accesses[0].result(), f"{label}: captured {status_text(after)}")
        else:
            length = tapmodel.data_register(code)
            bits = rng.getrandbits(length + 8)
            captured = await jtag.dr_scan(bits, length + 8)
            expected = {IDCODE: IDCODE_VALUE, DBG_CTRL: debug.pack_ctrl_capture(0, 0)}.get(code, 0)
            bench.expect(captured & ((1 << length) - 1) == expected and captured >> length == bits & 0xFF,
                         f"{label}: data scan out {captured:#x}")
    bench.finish()


async def chatter(bench, until_ps, final):
    dut = bench.dut
    while get_sim_time("ps") < until_ps:
        dut.i_dbg_en.value = bench.rng.getrandbits(1)
        await Timer(bench.rng.randrange(200, 4_000), "ps")
    dut.i_dbg_en.value = final


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def debug_enable(dut):
    """i_dbg_en low refuses accesses without presenting them; chattering gives one or the other."""
    bench = await new_bench(dut, "debug_enable")
    jtag = bench.jtag
    rng = bench.rng

    # held low
    dut.i_dbg_en.value = 0
    await bench.settle()
    for _ in range(6):
        request = bench.new_request()
        await bench.start_access(request)
        captured = await bench.result(4)
        bench.expect(captured == (DISABLED, 0), f"{request} with i_dbg_en low: {status_text(captured)}")
        await bench.settle()
        bench.expect(not bench.accesses_of(request), f"{request} presented with i_dbg_en low")
        sticky, outstanding = await bench.ctrl()
        bench.expect((sticky, outstanding) == (0, 0), "DBG_CTRL with i_dbg_en low")
        await bench.select(IDCODE)
        captured = await jtag.dr_scan(0, 32)
        bench.expect(captured == IDCODE_VALUE, f"IDCODE with i_dbg_en low: {captured:#x}")
    dut.i_dbg_en.value = 1
    await bench.settle()
    await bench.checked_access(bench.new_request())

    # chattering around the update edge and the presentation
    for _ in range(24):
        await bench.shift_phase()
        request = bench.new_request()
        bench.plan_answer(request)
        await bench.start_access(request)
        now = get_sim_time("ps")
        begin = now + rng.randrange(0, 30_000)
        end = begin + rng.randrange(2_000, 40_000)
        final = rng.getrandbits(1)

        async def noise():
            await Timer(begin - now, "ps")
            await chatter(bench, end, final)

        task = cocotb.start_soon(noise())
        captured = await bench.result(4)
        await task
        await bench.settle()
        accesses = bench.accesses_of(request)
        if captured == (DISABLED, 0):
            bench.expect(not accesses, f"{request}: disabled but presented")
        elif bench.expect(len(accesses) == 1, f"{request}: captured {status_text(captured)}, presented "
                          f"{len(accesses)} times"):
            bench.expect(captured == accesses[0].result(), f"{request}: captured {status_text(captured)}, "
                         f"expected {status_text(accesses[0].result())} or disabled")
        dut.i_dbg_en.value = 1
    await bench.settle()
    await bench.checked_access(bench.new_request())
    bench.finish()


async def wiggle(bench, duration_ps, quiet=True):
    """TMS and TDI toggled at random with TCK held; TDO and its enable must not move and,
    when quiet, no access may start."""
    dut = bench.dut
    # after the edge that the driver has just made has been evaluated
    await Timer(10, "ps")
    outputs = (int(dut.o_tdo_en.value), int(dut.o_tdo.value))
    tms = int(dut.i_tms.value)
    tdi = int(dut.i_tdi.value)
    count = len(bench.accesses)
    end = get_sim_time("ps") + duration_ps
    while get_sim_time("ps") < end:
        dut.i_tms.value = bench.rng.getrandbits(1)
        dut.i_tdi.value = bench.rng.getrandbits(1)
        await Timer(bench.rng.randrange(100, 5_000), "ps")
        now = (int(dut.o_tdo_en.value), int(dut.o_tdo.value))
        if now != outputs:
            bench.expect(False, f"{bench.jtag.state}: o_tdo_en, o_tdo moved from {outputs} to {now} with TCK held")
            break
    dut.i_tms.value = tms
    dut.i_tdi.value = tdi
    started = [access.payload for access in bench.accesses[count:]]
    bench.expect(not quiet or not started, f"{bench.jtag.state}: access {started} started with TCK held")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def pins_with_tck_stopped(dut):
    """TMS and TDI toggling while TCK is held at either level change nothing."""
    bench = await new_bench(dut, "pins_with_tck_stopped")
    jtag = bench.jtag
    rng = bench.rng
    for level in (0, 1):
        # in the middle of an IDCODE scan
        await jtag.tms_reset()
        await jtag.goto(SHIFT_DR)
        bits = rng.getrandbits(32)
        out = 0
        for index in range(32):
            last = int(index == 31)
            if index in (0, 7, 31):
                if level:
                    bit = await jtag.rise(last, bits >> index & 1)
                    await wiggle(bench, 150_000)
                    await jtag.fall()
                else:
                    await wiggle(bench, 150_000)
                    bit = await jtag.clock(last, bits >> index & 1)
            else:
                bit = await jtag.clock(last, bits >> index & 1)
            out |= bit << index
        bench.expect(out == IDCODE_VALUE, f"IDCODE scan with TCK held: {out:#x}")

        # in every state of an access scan, up to the update edge
        await bench.select(DBG_ACCESS)
        request = bench.new_request()
        bench.plan_answer(request)
        value = debug.pack_access(request.op, request.address, request.data)
        for state in (IDLE, SELECT_DR, CAPTURE_DR, SHIFT_DR):
            await jtag.goto(state)
            await wiggle(bench, 60_000)
        for index in range(ACCESS_W):
            await jtag.clock(int(index == ACCESS_W - 1), value >> index & 1)
            if index in (0, 20):
                await wiggle(bench, 60_000)
        for state in (EXIT1_DR, PAUSE_DR, EXIT2_DR, UPDATE_DR):
            await jtag.goto(state)
            await wiggle(bench, 60_000)
        bench.expect(not bench.accesses_of(request), f"{request} started before its update edge")
        await jtag.rise(0)
        if level:
            await wiggle(bench, 60_000, quiet=False)
        await jtag.fall()
        await jtag.idle(3)
        captured = await bench.access_scan(bench.none_update())
        accesses = bench.accesses_of(request)
        if bench.expect(len(accesses) == 1, f"{request} presented {len(accesses)} times after held TCK"):
            bench.expect(captured == accesses[0].result(), f"{request}: captured {status_text(captured)}")

        # instruction scan
        await jtag.goto(PAUSE_IR)
        await wiggle(bench, 60_000)
        await jtag.goto(SHIFT_IR)
        await wiggle(bench, 60_000)
        for index in range(tapmodel.IR_LENGTH):
            await jtag.clock(int(index == 4), DBG_CTRL >> index & 1)
        await jtag.goto(UPDATE_IR)
        await wiggle(bench, 60_000)
        await jtag.goto(IDLE)
        sticky, outstanding = await bench.ctrl()
        bench.expect(jtag.tap.instruction == DBG_CTRL and (sticky, outstanding) == (0, 0), "DBG_CTRL after held TCK")
        await jtag.goto(RESET)
        await wiggle(bench, 60_000)
    bench.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def slow_tck(dut):
    """A 200 ns TCK: one Run-Test/Idle edge fewer is enough."""
    bench = await new_bench(dut, "slow_tck")
    bench.jtag.period_ns = SLOW_TCK_NS
    previous = None
    for latency in (1, 2, None):
        for idle_edges in range(5):
            bench.latency = latency
            await bench.shift_phase()
            request = bench.new_request()
            captured = await bench.checked_access(request, idle_edges, previous, strict_from=3)
            accesses = bench.accesses_of(request)
            expected = accesses[0].result() if len(accesses) == 1 else None
            sticky, outstanding = await bench.ctrl(clear=True)
            bench.expect(sticky == int(captured == (BUSY, 0)), f"{request}: sticky busy {sticky} after "
                         f"{status_text(captured)}")
            if sticky:
                captured = await bench.access_scan(bench.none_update())
                bench.expect(captured == expected, f"{request}: after clearing sticky busy captured "
                             f"{status_text(captured)}")
            previous = expected
    bench.latency = None
    bench.finish()
