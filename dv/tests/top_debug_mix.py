import logging
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from env import offline
from env.bench import Bench
from env.jtag import JtagDriver
from env.scenario import MbistEntry, Scenario
from env.scoreboard import compare
from model import debug
from model import records as rec
from model import tap as tapmodel

CYCLE_NS = 2.5
TCK_NS = 20.0
HALF_TCK_CYCLES = 4
IDLE_EDGES = 4
# A request is taken between the first and the ninth core cycle after its update edge: up to
# three for the synchronizer, one for the request register and one behind an APB access.
TAKEN_AFTER_UPDATE = (1, 9)
# the result is back at the tck side by the fifth TCK edge after the update
RESULT_TAKEN_CYCLES = 44
KEY_FAULT = 1 << rec.FAULT_KEY_SEQUENCE
OWNERS = (
    (rec.REG_RQ_THRESHOLD, rec.REG_FAULT_IRQ_EN, rec.REG_QUIESCE_CFG),
    (rec.REG_FAULT_CLASS0, rec.REG_FAULT_CLASS1, rec.REG_BUDGET, rec.REG_CLOCK_CFG),
)
FIELDS = {
    rec.REG_BUDGET: 0xFFF,
    rec.REG_FAULT_CLASS0: 0xFFFFFFFF,
    rec.REG_FAULT_CLASS1: 0xF,
    rec.REG_FAULT_IRQ_EN: (1 << rec.NUM_FAULT_SOURCES) - 1 | 1 << 29 | 1 << 30,
    rec.REG_RQ_THRESHOLD: 0x7F,
    rec.REG_QUIESCE_CFG: 0xFFFFFFFF,
    rec.REG_CLOCK_CFG: 0xFFFFFFFF,
}
BAD_ADDRESSES = (0x090, 0x0F0, 0x400, 0xFFC, 0x002, 0x019, 0x03E)
log = logging.getLogger("cocotb.top")


class Problems(list):
    def expect(self, condition, message):
        if not condition:
            self.append(message)


def status_name(status):
    if status is None or not 0 <= status < len(debug.STATUS_NAMES):
        return str(status)
    return debug.STATUS_NAMES[status]


def ready(transfer):
    """Cycle of o_pready of a monitored APB transfer."""
    return transfer.cycle + 1 + transfer.waits


# scenarios and the register model after their boot
def bypass_scenario():
    scenario = Scenario(rec.DEFAULT_BUILD, bypass=1)
    scenario.add(MbistEntry(2, last_macro=0, address_bits=1, column_bits=0))
    return scenario


def queue_scenario(count):
    scenario = Scenario(rec.DEFAULT_BUILD)
    for index in range(count):
        scenario.add(MbistEntry(index, last_macro=0, address_bits=1, column_bits=0, memory_seed=7))
    return scenario


def booted_registers(scenario, locked=True):
    """The register model once the boot of the scenario is over and no session runs, with no
    fault source set and an empty queue."""
    boot = scenario.boot()
    model = debug.Registers(scenario.build)
    model.locked = locked
    model.config.update(boot.config)
    model.stored_parity = debug.parity(model.config_word())
    model.boot_status = rec.BOOT_STATUS_PORT_LAYOUT.pack(**boot.port_status())
    model.session_state = rec.SESSION_IDLE
    model.fuse_load_done = 1
    model.trim_codes = scenario.fuse_trim
    model.capture_table = boot.capture_table
    return model


class History:
    """Register values over time. A write takes effect somewhere in a window of core cycles
    (one cycle for APB, the access window for the debug port), so a read may return any
    value the register can have held during its own window. EVENT_STATUS is left out."""

    def __init__(self, model):
        self.model = model
        self.values = {address: [(model.read_value(address), -1, -1)]
                       for address in debug.MAPPED_REGISTERS if address != rec.REG_EVENT_STATUS}

    def write(self, address, data, first, last):
        self.model.write(address, data)
        value = self.model.read_value(address)
        if address in self.values and value != self.values[address][-1][0]:
            self.values[address].append((value, first, last))

    def allowed(self, address, first, last):
        history = self.values[address]
        start = max(i for i, (_, _, latest) in enumerate(history) if latest <= first)
        end = max(i for i, (_, earliest, _) in enumerate(history) if earliest <= last)
        return {value for value, _, _ in history[start:end + 1]}


# apb
async def transfer_after(bench, count):
    """The transfer that the monitor recorded at position count."""
    for _ in range(6):
        if len(bench.apb.transfers) > count:
            return bench.apb.transfers[count]
        await FallingEdge(bench.dut.i_clk)
    raise AssertionError(f"APB transfer {count} not seen by the monitor")


async def apb_write(bench, address, value, strobe=0xF):
    count = len(bench.apb.transfers)
    await bench.apb.raw_write(address, value, strobe)
    return await transfer_after(bench, count)


async def apb_read(bench, address):
    count = len(bench.apb.transfers)
    await bench.apb.read(address, error=None)
    return await transfer_after(bench, count)


async def model_write(bench, model, problems, address, value, what):
    """An APB write that the model applies too, with PSLVERR checked against it."""
    error, _ = model.write(address, value)
    transfer = await apb_write(bench, address, value)
    problems.expect(transfer.error == int(error),
                    f"{what}: APB write of {value:#x} to {address:#x}: PSLVERR {transfer.error}, model {int(error)}")
    return transfer


async def check_lock(bench, model, problems, what):
    """LOCK and FAULT_STATUS against the model. On a mismatch the model takes what was read,
    so later cases start from the design's state."""
    locked = (await apb_read(bench, rec.REG_LOCK)).read_data
    status = (await apb_read(bench, rec.REG_FAULT_STATUS)).read_data
    want = (model.read_value(rec.REG_LOCK), model.read_value(rec.REG_FAULT_STATUS))
    if (locked, status) != want:
        problems.append(f"{what}: LOCK {locked}, FAULT_STATUS {status:#x}; model {want[0]}, {want[1]:#x}")
        model.locked = bool(locked & 1)
        model.fault_status = status & ((1 << rec.NUM_FAULT_SOURCES) - 1)
        model.inject_status = status >> 30
    problems.expect(not model.armed, f"{what}: the case ends with the key sequence armed")
    model.armed = False


async def restore(bench, model, problems, what, locked):
    """Clear the fault sources and lock or unlock the block, through the model."""
    if model.locked and (model.fault_status or not locked):
        await model_write(bench, model, problems, rec.REG_KEY, rec.KEY_FIRST, what)
        await model_write(bench, model, problems, rec.REG_KEY, rec.KEY_SECOND, what)
    if model.fault_status:
        await model_write(bench, model, problems, rec.REG_FAULT_STATUS, model.fault_status, what)
    if locked and not model.locked:
        await model_write(bench, model, problems, rec.REG_LOCK, 1, what)


def unmatched_double_waits(transfers, accesses):
    """APB transfers with two wait states that no debug access can explain. Each debug
    access that reached the block delays at most one APB access, the one whose first access
    cycle it was taken in."""
    windows = sorted(
        (access.start + TAKEN_AFTER_UPDATE[0], access.start + TAKEN_AFTER_UPDATE[1])
        for access in accesses
        if access.start is not None and access.status not in (debug.STATUS_DISABLED, None)
    )
    used = [False] * len(windows)
    unmatched = []
    for transfer in sorted((t for t in transfers if t.waits == 2), key=lambda t: t.cycle):
        first = transfer.cycle + 1
        for index, (low, high) in enumerate(windows):
            if not used[index] and low <= first <= high:
                used[index] = True
                break
        else:
            unmatched.append(transfer)
    return unmatched


# debugger
class Pins(JtagDriver):
    """The pin driver, keeping the core cycle of the last capture and update edges."""

    def __init__(self, bench):
        super().__init__(bench.dut, TCK_NS)
        self.bench = bench
        self.last_capture = None
        self.last_update = None

    async def clock(self, tms, tdi=0):
        rise = self.bench.cycle + HALF_TCK_CYCLES
        if self.tap.state == tapmodel.CAPTURE_DR:
            self.last_capture = rise
        elif self.tap.state == tapmodel.UPDATE_DR:
            self.last_update = rise
        return await super().clock(tms, tdi)


class Access:
    __slots__ = ("op", "address", "data", "start", "end", "status", "read_data")

    def __init__(self, op, address, data):
        self.op = op
        self.address = address
        self.data = data
        self.start = None
        self.end = None
        self.status = None
        self.read_data = None

    @property
    def write(self):
        return self.op == debug.OP_WRITE

    def describe(self):
        kind = "write" if self.write else "read"
        data = "-" if self.read_data is None else hex(self.read_data)
        return (f"debug {kind} of {self.address:#x} (data {self.data:#x}, update at cycle {self.start}): "
                f"{status_name(self.status)}, data {data}")


class Debugger:
    """A debugger on the JTAG pins. Each DBG_ACCESS scan captures the result of the access
    started by the previous one, which is the usual way to pipeline them."""

    def __init__(self, bench):
        self.bench = bench
        self.pins = Pins(bench)
        self.accesses = []
        self.pending = None
        self.instruction = tapmodel.IDCODE
        self.problems = Problems()

    async def attach(self, tms_reset=True):
        """TRST, and with tms_reset five TMS-high edges as well, then the IDCODE check."""
        await self.pins.trst()
        if tms_reset:
            await self.pins.tms_reset()
        self.instruction = tapmodel.IDCODE
        idcode = await self.pins.dr_scan(0, debug.IDCODE_W)
        self.problems.expect(idcode == self.pins.tap.idcode, f"IDCODE scan {idcode:#x}, expected {self.pins.tap.idcode:#x}")
        await self.select(debug.IR_DBG_ACCESS)

    async def select(self, instruction):
        if self.pins.state == tapmodel.UPDATE_DR:
            await self.pins.idle(1)
        captured = await self.pins.ir_scan(instruction)
        self.problems.expect(captured == tapmodel.IR_CAPTURE, f"IR capture {captured:#07b}")
        self.instruction = instruction

    async def load(self, op, address, data=0):
        """Shift an access in and stop in Update-DR with TCK low; run() makes the update edge."""
        if self.instruction != debug.IR_DBG_ACCESS:
            await self.select(debug.IR_DBG_ACCESS)
        captured = await self.pins.dr_scan(debug.pack_access(op, address, data), debug.ACCESS_W, end=tapmodel.UPDATE_DR)
        self._take(captured)
        access = Access(op, address, data)
        self.pending = access
        self.accesses.append(access)
        return access

    async def run(self, edges=IDLE_EDGES):
        access = self.pending
        await self.pins.idle(edges)
        if access is not None and access.start is None:
            access.start = self.pins.last_update
        return access

    async def issue(self, op, address, data=0, edges=IDLE_EDGES):
        await self.load(op, address, data)
        return await self.run(edges)

    async def flush(self):
        """Capture the pending result with a scan that starts nothing."""
        if self.instruction != debug.IR_DBG_ACCESS:
            await self.select(debug.IR_DBG_ACCESS)
        captured = await self.pins.dr_scan(debug.pack_access(debug.OP_NONE, 0), debug.ACCESS_W)
        self._take(captured)
        return captured

    def _take(self, captured):
        access, self.pending = self.pending, None
        if access is None:
            return
        access.end = self.pins.last_capture
        try:
            access.status, access.read_data = debug.unpack_access_capture(captured)
        except ValueError as error:
            self.problems.append(f"{access.describe()}: {error}")

    async def access(self, op, address, data=0, edges=IDLE_EDGES):
        access = await self.issue(op, address, data, edges)
        await self.flush()
        return access

    async def read(self, address):
        return await self.access(debug.OP_READ, address)

    async def read_all(self, addresses):
        """Reads back to back, each scan capturing the result of the one before."""
        accesses = [await self.issue(debug.OP_READ, address) for address in addresses]
        await self.flush()
        return accesses

    async def write(self, address, data):
        return await self.access(debug.OP_WRITE, address, data)

    async def ctrl(self, value=0):
        """DBG_CTRL scan; returns its captured fields."""
        await self.select(debug.IR_DBG_CTRL)
        captured = await self.pins.dr_scan(value, debug.CTRL_W)
        await self.select(debug.IR_DBG_ACCESS)
        return debug.unpack_ctrl(captured)

    async def expect_quiet(self, what):
        """DBG_CTRL shows the version, the length, no sticky busy and nothing outstanding."""
        fields = await self.ctrl()
        want = debug.unpack_ctrl(debug.pack_ctrl_capture())
        self.problems.expect(fields == want, f"{what}: DBG_CTRL {fields}, expected {want}")

    def finish(self, problems):
        problems += self.problems
        errors = self.pins.tdo_en_errors
        problems.expect(not errors, f"o_tdo_en wrong at {len(errors)} edges, first (edge, state, value) {errors[:3]}")


def capture_status(captured):
    try:
        return debug.unpack_access_capture(captured)[0]
    except ValueError:
        return None


def expect_answer(problems, access, answer, what=""):
    """A captured result against the model's (status, data)."""
    seen = (access.status, access.read_data)
    if seen != tuple(answer):
        prefix = f"{what}: " if what else ""
        problems.append(f"{prefix}{access.describe()}, model {status_name(answer[0])} with data {answer[1]:#x}")


async def start_bench(dut, seed, scenario, tms_reset=True):
    bench = Bench(dut, seed=seed, debugger=True)
    bench.unmeasured_counter_clocks()
    scenario.configure(bench)
    await bench.power_on(fuse_trim=scenario.fuse_trim)
    dut.i_dbg_en.value = 1
    debugger = Debugger(bench)
    await debugger.attach(tms_reset)
    return bench, debugger


# concurrent traffic
def random_access(rng, owned, firmware):
    """(write, address, value, strobe) of one access of a random stream."""
    pick = rng.random()
    if pick < 0.35:
        address = rng.choice(owned)
        return True, address, rng.getrandbits(32) & FIELDS[address], 0xF
    if pick < 0.78:
        return False, rng.choice(debug.MAPPED_REGISTERS), 0, 0xF
    if pick < 0.86:
        return rng.random() < 0.5, rng.choice(BAD_ADDRESSES), rng.getrandbits(32), 0xF
    if pick < 0.90:
        return True, rec.REG_RQ_POP, rng.getrandbits(8), 0xF
    if pick < 0.94:
        return True, rec.REG_SESSION_CTRL, rng.getrandbits(5), 0xF
    if pick < 0.97 or not firmware:
        return True, rng.choice((rec.REG_ID, rec.REG_BUILD, rec.REG_RQ_STATUS)), rng.getrandbits(32), 0xF
    address = rng.choice(owned)
    return True, address, rng.getrandbits(32) & FIELDS[address], rng.choice((0x1, 0x3, 0x7, 0xE, 0xC))


async def firmware_stream(bench, history, owned, rng, stop, log):
    """Random APB accesses until stop is set. The errors are predicted when the access is
    made, which holds because no access of either stream changes the rules for the other."""
    model = history.model
    while not stop:
        write, address, value, strobe = random_access(rng, owned, firmware=True)
        if address == rec.REG_EVENT_STATUS:
            continue
        if write:
            error = model.write_error(address, value, strobe)
            for _ in range(rng.randint(0, 3)):
                await RisingEdge(bench.dut.i_clk)
            transfer = await apb_write(bench, address, value, strobe)
            if not error and not transfer.error:
                history.write(address, value, ready(transfer) + 1, ready(transfer) + 1)
        else:
            error = model.read(address)[0]
            transfer = await apb_read(bench, address)
        log.append((error, transfer))


async def debugger_stream(debugger, history, owned, rng, count):
    model = history.model
    accesses = []
    for _ in range(count):
        write, address, value, _ = random_access(rng, owned, firmware=False)
        if address == rec.REG_EVENT_STATUS:
            continue
        op = debug.OP_WRITE if write else debug.OP_READ
        access = await debugger.issue(op, address, value)
        accesses.append((model.predict_debug(op, address, value)[0], access))
    await debugger.flush()
    return accesses


def check_firmware(problems, history, log):
    for error, transfer in log:
        kind = "write" if transfer.write else "read"
        if transfer.error != int(error):
            problems.append(f"APB {kind} of {transfer.address:#x} at cycle {transfer.cycle}: PSLVERR "
                            f"{transfer.error}, model {int(error)}")
        if not transfer.write and not transfer.error and transfer.address in history.values:
            allowed = history.allowed(transfer.address, ready(transfer), ready(transfer))
            if transfer.read_data not in allowed:
                problems.append(f"APB read of {transfer.address:#x} at cycle {transfer.cycle}: "
                                f"{transfer.read_data:#x}, model {sorted(hex(v) for v in allowed)}")


def settle_debugger(problems, history, accesses):
    """Statuses of the debugger's stream, and its performed writes entered in the history."""
    for status, access in accesses:
        if access.status != status:
            problems.append(f"{access.describe()}, model {status_name(status)}")
        elif access.status == debug.STATUS_DONE and access.write:
            problems.expect(access.read_data == 0, f"{access.describe()}: a write returned data")
            history.write(access.address, access.data, access.start + 1, access.end)
        elif access.status == debug.STATUS_ERROR:
            problems.expect(access.read_data == 0, f"{access.describe()}: data with the error status")


def check_debugger_reads(problems, history, accesses):
    for _, access in accesses:
        if access.write or access.status != debug.STATUS_DONE or access.address not in history.values:
            continue
        allowed = history.allowed(access.address, access.start, access.end)
        if access.read_data not in allowed:
            problems.append(f"{access.describe()}: model {sorted(hex(v) for v in allowed)}")


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def firmware_and_debugger_traffic(dut):
    """Random APB and debug streams at once: every access answered as the model says, reads
    within the values their window allows, final values exact, and an APB transfer takes a
    second wait state only when a debug access met it."""
    scenario = bypass_scenario()
    bench, debugger = await start_bench(dut, 51, scenario)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 5_000)
    await bench.apb.unlock()
    problems = Problems()
    history = History(booted_registers(scenario, locked=False))
    firmware_rng = random.Random(511)
    debugger_rng = random.Random(512)
    firmware_log = []
    debug_accesses = []

    # two phases, the written registers swapped between the requesters
    for firmware_owns, debugger_owns in (OWNERS, OWNERS[::-1]):
        stop = []
        firmware = cocotb.start_soon(firmware_stream(bench, history, firmware_owns, firmware_rng, stop, firmware_log))
        accesses = await debugger_stream(debugger, history, debugger_owns, debugger_rng, 40)
        stop.append(True)
        await firmware
        settle_debugger(problems, history, accesses)
        debug_accesses += accesses
    check_firmware(problems, history, firmware_log)
    check_debugger_reads(problems, history, debug_accesses)

    # final values from both sides, the debug reads back to back
    model = history.model
    finals = sorted(history.values)
    for address in finals:
        want = model.read_value(address)
        seen = (await apb_read(bench, address)).read_data
        problems.expect(seen == want, f"final APB read of {address:#x}: {seen:#x}, model {want:#x}")
    for address, access in zip(finals, await debugger.read_all(finals)):
        expect_answer(problems, access, model.predict_debug(debug.OP_READ, address), "final")
    await debugger.expect_quiet("after the streams")

    transfers = [transfer for _, transfer in firmware_log]
    doubled = [transfer for transfer in transfers if transfer.waits == 2]
    unmatched = unmatched_double_waits(transfers, [access for _, access in debug_accesses])
    problems.expect(not unmatched, f"APB transfers with two wait states and no debug access taken in their first "
                                   f"access cycle: cycles {[t.cycle for t in unmatched[:5]]}")
    problems.expect(doubled, "no APB transfer met a debug access")
    log.info("%d APB transfers (%d with two wait states), %d debug accesses", len(transfers), len(doubled),
             len(debug_accesses))
    debugger.finish(problems)
    offline.conclude(bench, problems)


# key sequence
KEY_CASES = (
    ("debug write between the keys", True, [
        ("apb", rec.REG_KEY, rec.KEY_FIRST),
        ("debug", rec.REG_BUDGET, 0x123),
        ("apb", rec.REG_KEY, rec.KEY_SECOND),
    ]),
    ("debug read between the keys", True, [
        ("apb", rec.REG_KEY, rec.KEY_FIRST),
        ("debug", rec.REG_ID, None),
        ("apb", rec.REG_KEY, rec.KEY_SECOND),
    ]),
    ("first key from APB, second from the debug port", True, [
        ("apb", rec.REG_KEY, rec.KEY_FIRST),
        ("debug", rec.REG_KEY, rec.KEY_SECOND),
    ]),
    ("first key from the debug port, second from APB", True, [
        ("debug", rec.REG_KEY, rec.KEY_FIRST),
        ("apb", rec.REG_KEY, rec.KEY_SECOND),
    ]),
    ("first key from both", True, [
        ("apb", rec.REG_KEY, rec.KEY_FIRST),
        ("debug", rec.REG_KEY, rec.KEY_FIRST),
        ("apb", rec.REG_KEY, rec.KEY_SECOND),
    ]),
    ("debug write between the keys while unlocked", False, [
        ("apb", rec.REG_KEY, rec.KEY_FIRST),
        ("debug", rec.REG_RQ_THRESHOLD, 9),
        ("apb", rec.REG_KEY, rec.KEY_SECOND),
    ]),
)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def key_sequence_across_requesters(dut):
    """The two key writes from either requester: a debug write between them breaks the
    sequence, a debug read does not. Then a debug write timed against the second key write
    over a range of offsets must fall wholly before or wholly after it."""
    scenario = bypass_scenario()
    bench, debugger = await start_bench(dut, 52, scenario)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 5_000)
    problems = Problems()
    model = booted_registers(scenario, locked=True)

    for what, locked, steps in KEY_CASES:
        await restore(bench, model, problems, what, locked)
        for requester, address, value in steps:
            if requester == "apb":
                await model_write(bench, model, problems, address, value, what)
            elif value is None:
                expect_answer(problems, await debugger.read(address), model.debug_access(debug.OP_READ, address), what)
            else:
                answer = model.debug_access(debug.OP_WRITE, address, value)
                expect_answer(problems, await debugger.write(address, value), answer, what)
        await check_lock(bench, model, problems, what)
    for address in (rec.REG_BUDGET, rec.REG_RQ_THRESHOLD):
        seen = (await apb_read(bench, address)).read_data
        problems.expect(seen == model.read_value(address), f"{address:#x} reads {seen:#x}, model "
                                                           f"{model.read_value(address):#x}")

    # a debug write against the second key write
    orders = {"debug first": 0, "apb first": 0}
    for offset in range(0, 20):
        what = f"offset {offset}"
        value = offset + 1
        await restore(bench, model, problems, what, True)
        await model_write(bench, model, problems, rec.REG_KEY, rec.KEY_FIRST, what)
        access = await debugger.load(debug.OP_WRITE, rec.REG_RQ_THRESHOLD, value)
        await RisingEdge(dut.i_clk)
        await Timer(1, "ns")
        update = cocotb.start_soon(debugger.run())
        await bench.cycles(offset)
        count = len(bench.apb.transfers)
        await bench.apb.raw_write(rec.REG_KEY, rec.KEY_SECOND)
        transfer = await transfer_after(bench, count)
        await update
        await debugger.flush()

        predictions = {}
        for order in orders:
            outcome = model.snapshot()
            if order == "debug first":
                answer = outcome.debug_access(debug.OP_WRITE, rec.REG_RQ_THRESHOLD, value)
                outcome.write(rec.REG_KEY, rec.KEY_SECOND)
            else:
                outcome.write(rec.REG_KEY, rec.KEY_SECOND)
                answer = outcome.debug_access(debug.OP_WRITE, rec.REG_RQ_THRESHOLD, value)
            predictions[order] = (outcome, (*answer, outcome.read_value(rec.REG_LOCK),
                                            outcome.read_value(rec.REG_FAULT_STATUS),
                                            outcome.read_value(rec.REG_RQ_THRESHOLD)))
        seen = (access.status, access.read_data, (await apb_read(bench, rec.REG_LOCK)).read_data,
                (await apb_read(bench, rec.REG_FAULT_STATUS)).read_data,
                (await apb_read(bench, rec.REG_RQ_THRESHOLD)).read_data)
        what = (f"{what}: debug update at cycle {access.start}, APB setup at {transfer.cycle} with "
                f"{transfer.waits} wait states")
        order = next((order for order, (_, outcome) in predictions.items() if outcome == seen), None)
        # the APB write is taken in the cycle before its o_pready
        if order == "debug first":
            problems.expect(access.start + TAKEN_AFTER_UPDATE[0] < ready(transfer) - 1,
                            f"{what}: the debug write was taken first though it came later")
        elif order == "apb first":
            problems.expect(transfer.waits == 1, f"{what}: APB went first and still took two wait states")
            problems.expect(access.start + TAKEN_AFTER_UPDATE[1] > ready(transfer) - 1,
                            f"{what}: the APB write was taken first though the debug write came earlier")
        else:
            problems.append(f"{what}: (status, data, LOCK, FAULT_STATUS, RQ_THRESHOLD) {seen}, model "
                            f"{[outcome for _, outcome in predictions.values()]}")
            order = "debug first"
        orders[order] += 1
        model = predictions[order][0]
        await check_lock(bench, model, problems, what)
    problems.expect(all(orders.values()), f"orders seen {orders}")
    log.info("orders of the meeting writes %s", orders)
    await debugger.expect_quiet("after the key cases")
    debugger.finish(problems)
    offline.conclude(bench, problems)


# queue drain
class Consumer:
    """A reader of the result queue, on APB or on the debug port."""

    def __init__(self, name, bench, debugger=None):
        self.name = name
        self.bench = bench
        self.debugger = debugger
        self.problems = Problems()
        self.records = []
        self.refused = 0
        self.rng = None
        self.pause = (0, 0)

    async def read(self, addresses):
        """Reads of several registers; on the debug port each scan captures the result of the
        read before it."""
        if self.debugger is None:
            values = []
            for address in addresses:
                if self.rng is not None:
                    await self.bench.cycles(self.rng.randint(*self.pause))
                transfer = await apb_read(self.bench, address)
                self.problems.expect(not transfer.error, f"{self.name}: read of {address:#x} refused")
                values.append(transfer.read_data)
            return values
        accesses = [await self.debugger.issue(debug.OP_READ, address) for address in addresses]
        await self.debugger.flush()
        for access in accesses:
            self.problems.expect(access.status == debug.STATUS_DONE, f"{self.name}: {access.describe()}")
        return [access.read_data or 0 for access in accesses]

    async def pop(self, sequence):
        value = rec.RQ_POP_LAYOUT.pack(sequence=sequence)
        if self.debugger is None:
            transfer = await apb_write(self.bench, rec.REG_RQ_POP, value)
            return not transfer.error
        access = await self.debugger.write(rec.REG_RQ_POP, value)
        if access.status not in (debug.STATUS_DONE, debug.STATUS_ERROR) or access.read_data:
            self.problems.append(f"{self.name}: {access.describe()}")
        return access.status == debug.STATUS_DONE

    async def begin(self):
        """Status and the first two words; None when the queue is empty."""
        status, first, second = await self.read((rec.REG_RQ_STATUS, rec.REG_RQ_DATA0, rec.REG_RQ_DATA1))
        status = rec.RQ_STATUS_LAYOUT.unpack(status)
        if status["empty"]:
            return None
        return status["sequence"], [first, second]

    async def end(self, sequence, words):
        """The last two words and the pop; returns whether the pop was taken."""
        words = words + await self.read((rec.REG_RQ_DATA2, rec.REG_RQ_DATA3))
        if await self.pop(sequence):
            record = rec.ResultRecord.unpack(sum(word << (32 * i) for i, word in enumerate(words)))
            self.records.append((sequence, record))
            if self.debugger is not None:
                self.bench.monitors.external_pop(record)
            return True
        self.refused += 1
        return False

    async def take(self):
        started = await self.begin()
        if started is None:
            return None
        return await self.end(*started)

    async def drain(self):
        while await self.take() is not None:
            pass


@cocotb.test(timeout_time=600_000 * CYCLE_NS, timeout_unit="ns")
async def queue_drain_by_both(dut):
    """Firmware and the debugger drain the queue at once with the tagged pop. Two stale pops
    are forced, one on each side; every record is read exactly once and whole."""
    scenario = queue_scenario(12)
    bench, debugger = await start_bench(dut, 53, scenario)
    await bench.apb.unlock()
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)
    problems = Problems()
    expected = scenario.expected(bench)
    firmware = Consumer("firmware", bench)
    debug_port = Consumer("debugger", bench, debugger)
    status = rec.RQ_STATUS_LAYOUT.unpack((await apb_read(bench, rec.REG_RQ_STATUS)).read_data)
    want = {"level": len(expected), "empty": 0, "full": 0, "sequence": 0}
    problems.expect(status == want, f"RQ_STATUS after the session {status}, model {want}")

    # a stale pop on each side
    for slow, fast in ((firmware, debug_port), (debug_port, firmware)):
        sequence, words = await slow.begin()
        problems.expect(await fast.take(), f"{fast.name}: pop of a whole record refused")
        problems.expect(not await slow.end(sequence, words), f"{slow.name}: stale pop of record {sequence} taken")

    # both at once, firmware pausing before each read for about as long as a debug read takes
    firmware.rng = random.Random(531)
    firmware.pause = (100, 1200)
    task = cocotb.start_soon(firmware.drain())
    await debug_port.drain()
    await task

    taken = firmware.records + debug_port.records
    sequences = sorted(sequence for sequence, _ in taken)
    problems.expect(sequences == list(range(len(expected))), f"sequence numbers popped {sequences}")
    problems += compare([record for _, record in taken], expected)
    status = rec.RQ_STATUS_LAYOUT.unpack((await apb_read(bench, rec.REG_RQ_STATUS)).read_data)
    want = {"level": 0, "empty": 1, "full": 0, "sequence": len(expected) % rec.RQ_SEQ_MODULO}
    problems.expect(status == want, f"RQ_STATUS after the drain {status}, model {want}")
    problems.expect(firmware.records and debug_port.records,
                    f"records taken: firmware {len(firmware.records)}, debugger {len(debug_port.records)}")
    problems += firmware.problems + debug_port.problems
    log.info("records taken: firmware %d, debugger %d; pops refused: firmware %d, debugger %d",
             len(firmware.records), len(debug_port.records), firmware.refused, debug_port.refused)
    unmatched = unmatched_double_waits(bench.apb.transfers, debugger.accesses)
    problems.expect(not unmatched, f"APB transfers with two wait states and no debug access to explain them: "
                                   f"cycles {[t.cycle for t in unmatched[:5]]}")
    await debugger.expect_quiet("after the drain")
    debugger.finish(problems)
    offline.conclude(bench, problems)


# i_dbg_en and the pins
async def chatter(dut, rng, running):
    level = 1
    while running:
        level ^= 1
        dut.i_dbg_en.value = level
        await Timer(rng.randint(300, 30_000), "ps")


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def dbg_en_chatter(dut):
    """i_dbg_en held low refuses every access with the disabled status and changes nothing,
    even between the two key writes; chattering around an access gives disabled or a single
    performed access."""
    scenario = bypass_scenario()
    bench, debugger = await start_bench(dut, 54, scenario)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 5_000)
    problems = Problems()
    model = booted_registers(scenario, locked=True)

    # held low
    dut.i_dbg_en.value = 0
    await bench.cycles(8)
    await debugger.select(debug.IR_IDCODE)
    idcode = await debugger.pins.dr_scan(0, debug.IDCODE_W)
    problems.expect(idcode == debug.IDCODE_DEFAULT, f"IDCODE {idcode:#x} with i_dbg_en low")
    await debugger.expect_quiet("with i_dbg_en low")
    what = "i_dbg_en low"
    answer = model.debug_access(debug.OP_READ, rec.REG_ID, enabled=False)
    expect_answer(problems, await debugger.read(rec.REG_ID), answer, what)
    await model_write(bench, model, problems, rec.REG_KEY, rec.KEY_FIRST, what)
    answer = model.debug_access(debug.OP_WRITE, rec.REG_BUDGET, 0x55, enabled=False)
    expect_answer(problems, await debugger.write(rec.REG_BUDGET, 0x55), answer, what)
    await model_write(bench, model, problems, rec.REG_KEY, rec.KEY_SECOND, what)
    await check_lock(bench, model, problems, "disabled debug write between the keys")
    for address, value in ((rec.REG_RQ_THRESHOLD, 0x21), (rec.REG_LOCK, 1), (rec.REG_KEY, 0x77)):
        answer = model.debug_access(debug.OP_WRITE, address, value, enabled=False)
        expect_answer(problems, await debugger.write(address, value), answer, what)
    for address in (rec.REG_RQ_THRESHOLD, rec.REG_BUDGET):
        seen = (await apb_read(bench, address)).read_data
        problems.expect(seen == model.read_value(address), f"{what}: {address:#x} reads {seen:#x}, model "
                                                           f"{model.read_value(address):#x}")
    await check_lock(bench, model, problems, "disabled debug writes while unlocked")
    dut.i_dbg_en.value = 1
    await bench.cycles(8)
    expect_answer(problems, await debugger.read(rec.REG_ID), model.debug_access(debug.OP_READ, rec.REG_ID))

    # chattering around each access
    rng = random.Random(541)
    outcomes = {debug.STATUS_DONE: 0, debug.STATUS_DISABLED: 0}
    for trial in range(24):
        what = f"chatter trial {trial}"
        kind = trial % 3
        await restore(bench, model, problems, what, kind == 2)
        if kind == 0:
            op, address, value = debug.OP_READ, rec.REG_ID, 0
        elif kind == 1:
            op, address, value = debug.OP_WRITE, rec.REG_RQ_THRESHOLD, trial + 1
        else:
            op, address, value = debug.OP_WRITE, rec.REG_KEY, rec.KEY_FIRST
        running = [True]
        task = cocotb.start_soon(chatter(dut, rng, running))
        access = await debugger.access(op, address, value)
        running.clear()
        await task
        dut.i_dbg_en.value = 1
        if access.status not in outcomes:
            problems.append(f"{what}: {access.describe()}, expected done or disabled")
            continue
        outcomes[access.status] += 1
        answer = model.debug_access(op, address, value, enabled=access.status == debug.STATUS_DONE)
        expect_answer(problems, access, answer, what)
        if kind == 1:
            seen = (await apb_read(bench, rec.REG_RQ_THRESHOLD)).read_data
            problems.expect(seen == model.read_value(rec.REG_RQ_THRESHOLD),
                            f"{what}: {access.describe()}, RQ_THRESHOLD {seen:#x}, model "
                            f"{model.read_value(rec.REG_RQ_THRESHOLD):#x}")
        elif kind == 2:
            await model_write(bench, model, problems, rec.REG_KEY, rec.KEY_SECOND, what)
            await check_lock(bench, model, problems, f"{what}: {access.describe()}")
    problems.expect(all(outcomes.values()), f"outcomes under chatter {outcomes}")
    log.info("outcomes under chatter: %d done, %d disabled", outcomes[debug.STATUS_DONE],
             outcomes[debug.STATUS_DISABLED])
    await debugger.expect_quiet("after the chatter")
    debugger.finish(problems)
    offline.conclude(bench, problems)


async def wiggle(dut, rng, duration_ns, problems, what):
    """TMS and TDI toggled at random with TCK held; o_tdo and o_tdo_en must hold too."""
    outputs = (int(dut.o_tdo.value), int(dut.o_tdo_en.value))
    elapsed = 0
    while elapsed < duration_ns * 1000:
        dut.i_tms.value = rng.getrandbits(1)
        dut.i_tdi.value = rng.getrandbits(1)
        step = rng.randint(300, 7_000)
        await Timer(step, "ps")
        elapsed += step
        seen = (int(dut.o_tdo.value), int(dut.o_tdo_en.value))
        if seen != outputs:
            problems.append(f"{what}: (o_tdo, o_tdo_en) changed from {outputs} to {seen} with TCK held")
            return


async def paused_clock(pins, tms, tdi, rng, problems, what):
    """One TCK cycle held high for a while, with TMS and TDI toggled during the pause."""
    dut = pins.dut
    half = pins.period_ns / 2
    dut.i_tms.value = tms
    dut.i_tdi.value = tdi
    await Timer(half, "ns")
    tdo = int(dut.o_tdo.value)
    if int(dut.o_tdo_en.value) != (pins.tap.state in tapmodel.SHIFT_STATES):
        pins.tdo_en_errors.append((pins.edges, pins.tap.state, int(dut.o_tdo_en.value)))
    dut.i_tck.value = 1
    pins.tap.step(tms, tdi)
    pins.edges += 1
    await Timer(half, "ns")
    await wiggle(dut, rng, 200, problems, what)
    dut.i_tck.value = 0
    return tdo


async def shift_with_stops(pins, value, length, state, stops, rng, problems):
    """A shift like the driver's that holds TCK low before the bits named "low" and high
    after those named "high"; returns the captured value."""
    await pins.goto(state)
    captured = 0
    for bit in range(length):
        tms = int(bit == length - 1)
        tdi = value >> bit & 1
        what = f"{state} bit {bit}"
        if stops.get(bit) == "low":
            await wiggle(pins.dut, rng, 300, problems, what)
        if stops.get(bit) == "high":
            tdo = await paused_clock(pins, tms, tdi, rng, problems, what)
        else:
            tdo = await pins.clock(tms, tdi)
        captured |= tdo << bit
    return captured


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def pins_toggled_with_tck_stopped(dut):
    """TMS and TDI toggling while TCK is stopped low or high, in Test-Logic-Reset, in
    Update-DR before the update edge, in Run-Test/Idle with an access outstanding and in the
    middle of IR and DR shifts: nothing moves, and the scans that follow give what the model
    predicts. The first scan follows the TRST pulse straight away, with no TMS reset."""
    scenario = bypass_scenario()
    bench, debugger = await start_bench(dut, 55, scenario, tms_reset=False)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 5_000)
    await bench.apb.unlock()
    problems = Problems()
    model = booted_registers(scenario, locked=False)
    rng = random.Random(551)
    pins = debugger.pins

    # test-logic-reset
    await pins.tms_reset()
    await wiggle(dut, rng, 500, problems, "Test-Logic-Reset")
    idcode = await pins.dr_scan(0, debug.IDCODE_W)
    problems.expect(idcode == debug.IDCODE_DEFAULT, f"IDCODE {idcode:#x} after toggling in Test-Logic-Reset")
    debugger.instruction = tapmodel.IDCODE

    # update-dr before its edge, then run-test/idle with the access outstanding
    await debugger.select(debug.IR_DBG_ACCESS)
    access = await debugger.load(debug.OP_WRITE, rec.REG_RQ_THRESHOLD, 0x2A)
    await wiggle(dut, rng, 400, problems, "Update-DR")
    await pins.idle(2)
    access.start = pins.last_update
    await wiggle(dut, rng, 400, problems, "Run-Test/Idle")
    await pins.idle(2)
    await debugger.flush()
    expect_answer(problems, access, model.debug_access(debug.OP_WRITE, rec.REG_RQ_THRESHOLD, 0x2A), "Run-Test/Idle")
    seen = (await apb_read(bench, rec.REG_RQ_THRESHOLD)).read_data
    problems.expect(seen == model.read_value(rec.REG_RQ_THRESHOLD), f"RQ_THRESHOLD {seen:#x} after the write")

    # shift-dr stopped low and high
    value = debug.pack_access(debug.OP_WRITE, rec.REG_RQ_THRESHOLD, 0x55)
    captured = await shift_with_stops(pins, value, debug.ACCESS_W, tapmodel.SHIFT_DR, {7: "low", 23: "high", 38: "low"},
                                      rng, problems)
    problems.expect(capture_status(captured) == debug.STATUS_DONE, f"DBG_ACCESS capture {captured:#x} after a done write")
    await pins.goto(tapmodel.UPDATE_DR)
    access = Access(debug.OP_WRITE, rec.REG_RQ_THRESHOLD, 0x55)
    debugger.pending = access
    debugger.accesses.append(access)
    await debugger.run()
    await debugger.flush()
    expect_answer(problems, access, model.debug_access(debug.OP_WRITE, rec.REG_RQ_THRESHOLD, 0x55), "Shift-DR")
    seen = (await apb_read(bench, rec.REG_RQ_THRESHOLD)).read_data
    problems.expect(seen == model.read_value(rec.REG_RQ_THRESHOLD),
                    f"RQ_THRESHOLD {seen:#x} after a write shifted in with TCK stopped")

    # shift-ir stopped high, then a read of what the write left
    captured = await shift_with_stops(pins, debug.IR_DBG_CTRL, tapmodel.IR_LENGTH, tapmodel.SHIFT_IR, {2: "high", 4: "low"},
                                      rng, problems)
    problems.expect(captured == tapmodel.IR_CAPTURE, f"IR capture {captured:#07b}")
    await pins.goto(tapmodel.IDLE)
    debugger.instruction = debug.IR_DBG_CTRL
    captured = await pins.dr_scan(0, debug.CTRL_W)
    problems.expect(captured == debug.pack_ctrl_capture(), f"DBG_CTRL {captured:#x}, model {debug.pack_ctrl_capture():#x}")
    answer = model.debug_access(debug.OP_READ, rec.REG_RQ_THRESHOLD)
    expect_answer(problems, await debugger.read(rec.REG_RQ_THRESHOLD), answer, "Shift-IR")

    # pause-dr, left through Exit2-DR without a shift, so the captured operation 0 starts nothing
    access = await debugger.issue(debug.OP_READ, rec.REG_ID)
    await pins.goto(tapmodel.PAUSE_DR)
    await wiggle(dut, rng, 400, problems, "Pause-DR")
    await pins.goto(tapmodel.UPDATE_DR)
    await pins.idle(1)
    await debugger.flush()
    expect_answer(problems, access, model.debug_access(debug.OP_READ, rec.REG_ID), "Pause-DR")
    await debugger.expect_quiet("after the stopped clock")
    debugger.finish(problems)
    offline.conclude(bench, problems)


# core reset
async def answer_after_reset(debugger, edges):
    """Update edge of the loaded access, then its result. A busy capture while the core is in
    reset sets sticky busy, which is cleared before the next try, so a late answer is still
    seen."""
    access = await debugger.run(edges)
    for _ in range(4):
        await debugger.flush()
        if access.status != debug.STATUS_BUSY:
            break
        await debugger.ctrl(debug.ctrl_clear_value())
        debugger.pending = access
        await debugger.pins.idle(IDLE_EDGES)
    return access


async def first_key_outcome(bench, problems, performed, what):
    """After a debug write of the first key, a second key from APB unlocks exactly when the
    debug write was performed after the last reset. Returns the model."""
    model = debug.Registers()
    if performed:
        model.write(rec.REG_KEY, rec.KEY_FIRST)
    await model_write(bench, model, problems, rec.REG_KEY, rec.KEY_SECOND, what)
    await check_lock(bench, model, problems, what)
    return model


def allowed_statuses(delay, early, late):
    if delay <= early:
        return (debug.STATUS_RESET,)
    if delay >= late:
        return (debug.STATUS_DONE,)
    return debug.STATUS_RESET, debug.STATUS_DONE


async def after_boot(bench, debugger, problems, what, level, locked=True):
    """Debug accesses once the boot that follows a core reset is over."""
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)
    status = rec.RQ_STATUS_LAYOUT.pack(level=level, empty=int(level == 0))
    answers = {rec.REG_ID: rec.ID_VALUE, rec.REG_LOCK: int(locked), rec.REG_RQ_STATUS: status}
    for access in await debugger.read_all(list(answers)):
        expect_answer(problems, access, (debug.STATUS_DONE, answers[access.address]), what)
    await debugger.expect_quiet(what)


@cocotb.test(timeout_time=600_000 * CYCLE_NS, timeout_unit="ns")
async def core_reset_during_debug_access(dut):
    """A core reset struck at a range of delays after the update of a debug read or first key
    write: the answer is the reset status or the result as the reset table allows, the write
    is never performed after the reset, the block is locked and the queue empty at once, and
    the debug port works after the boot."""
    scenario = queue_scenario(2)
    bench, debugger = await start_bench(dut, 56, scenario)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)
    problems = Problems()
    level = len(scenario.expected(bench))
    empty = rec.RQ_STATUS_LAYOUT.pack(empty=1)

    for trial, strike in enumerate((0, 1, 3, 5, 7, 9, 12, 16, 24, 32, 48, 64)):
        write = trial % 2 == 1
        if write:
            access = await debugger.load(debug.OP_WRITE, rec.REG_KEY, rec.KEY_FIRST)
        else:
            access = await debugger.load(debug.OP_READ, rec.REG_ID)
        await RisingEdge(dut.i_clk)
        await Timer(1, "ns")
        answer = cocotb.start_soon(answer_after_reset(debugger, 12))
        await bench.cycles(HALF_TCK_CYCLES + strike)
        # core_reset drives i_rst_n low after the next edge, so the edge after that samples it
        reset_edge = bench.cycle + 2
        await bench.core_reset(4)
        queue = (await apb_read(bench, rec.REG_RQ_STATUS)).read_data
        locked = (await apb_read(bench, rec.REG_LOCK)).read_data
        await answer

        delay = reset_edge - access.start
        what = f"reset sampled {delay} cycles after the update"
        log.info("%s: %s", what, access.describe())
        allowed = allowed_statuses(delay, 3, RESULT_TAKEN_CYCLES)
        if access.status not in allowed:
            problems.append(f"{what}: {access.describe()}, allowed {[status_name(s) for s in allowed]}")
        elif write:
            expect_answer(problems, access, (access.status, 0), what)
        else:
            expect_answer(problems, access, (access.status, rec.ID_VALUE if access.status == debug.STATUS_DONE else 0),
                          what)
        problems.expect(queue == empty, f"{what}: RQ_STATUS {queue:#x} right after the reset, model {empty:#x}")
        problems.expect(locked == 1, f"{what}: LOCK {locked} right after the reset")
        if write:
            # whatever the answer, a first key taken before the reset is gone with it
            await first_key_outcome(bench, problems, False, what)
        await after_boot(bench, debugger, problems, what, level)

    await bench.apb.unlock()
    records = await bench.apb.drain()
    problems += compare(records, scenario.expected(bench))
    debugger.finish(problems)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def debug_access_at_reset_release(dut):
    """A first key write from the debug port whose update edge falls at a range of offsets
    around the end of a core reset, down to the first cycles after it: a request raised during
    the reset gets the reset status and is not performed, a later one is served, and the
    second key from APB unlocks exactly when the write was performed."""
    scenario = bypass_scenario()
    bench, debugger = await start_bench(dut, 57, scenario)
    await offline.wait_boot(bench, 20_000)
    problems = Problems()
    hold = 48
    outcomes = {}

    for offset in (-40, -8, -4, -3, -2, -1, 0, 1, 2, 3, 4, 5, 8):
        access = await debugger.load(debug.OP_WRITE, rec.REG_KEY, rec.KEY_FIRST)
        reset = cocotb.start_soon(bench.core_reset(hold))
        await RisingEdge(dut.i_clk)
        # i_rst_n rises just after edge release, so edge release + 1 is the first out of reset
        release = bench.cycle + hold
        await bench.cycles(hold + offset - HALF_TCK_CYCLES)
        await Timer(1, "ns")
        await answer_after_reset(debugger, IDLE_EDGES + max(0, -offset) // 8 + 2)
        await reset

        delay = access.start - release
        what = f"update {delay} cycles after the last cycle in reset"
        log.info("%s: %s", what, access.describe())
        outcomes[delay] = status_name(access.status)
        allowed = allowed_statuses(delay, -4, 4)
        if access.status not in allowed:
            problems.append(f"{what}: {access.describe()}, allowed {[status_name(s) for s in allowed]}")
        else:
            expect_answer(problems, access, (access.status, 0), what)
        model = await first_key_outcome(bench, problems, access.status == debug.STATUS_DONE, what)
    log.info("answers by update offset %s", outcomes)

    await after_boot(bench, debugger, problems, "after the last reset", 0, model.locked)
    debugger.finish(problems)
    offline.conclude(bench, problems)
