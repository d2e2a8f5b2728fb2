import logging
import random

import cocotb
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from env import offline
from env.apb import Transfer
from env.bench import Bench
from env.jtag import JtagDriver
from env.ports import reader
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
# A result is back at the tck side by the fifth edge after the update (3 idle edges suffice).
RESULT_TAKEN_CYCLES = 44
KEY_FAULT = 1 << rec.FAULT_KEY_SEQUENCE

WRITABLE = {
    rec.REG_BUDGET: 0xFFF,
    rec.REG_FAULT_CLASS0: 0xFFFFFFFF,
    rec.REG_FAULT_CLASS1: 0x3,
    rec.REG_FAULT_IRQ_EN: (1 << 17) - 1 | 1 << 29 | 1 << 30,
    rec.REG_RQ_THRESHOLD: 0x7F,
    rec.REG_QUIESCE_CFG: 0xFFFFFFFF,
    rec.REG_CLOCK_CFG: 0xFFFFFFFF,
}
OWNERS = (
    (rec.REG_RQ_THRESHOLD, rec.REG_FAULT_IRQ_EN, rec.REG_QUIESCE_CFG),
    (rec.REG_FAULT_CLASS0, rec.REG_FAULT_CLASS1, rec.REG_BUDGET, rec.REG_CLOCK_CFG),
)
READ_ONLY_WRITES = (rec.REG_ID, rec.REG_BUILD)
BAD_ADDRESSES = (0x078, 0x0F0, 0x400, 0xFFC, 0x002, 0x019, 0x03E)
STATUS_NAMES = dict(enumerate(debug.STATUS_NAMES))
log = logging.getLogger("cocotb.top")


class Problems(list):
    def expect(self, condition, message):
        if not condition:
            self.append(message)


def status_name(status):
    return STATUS_NAMES.get(status, str(status))


# scenarios
def bypass_scenario():
    scenario = Scenario(rec.DEFAULT_BUILD, bypass=1)
    scenario.add(MbistEntry(2, last_macro=0, address_bits=1, column_bits=0))
    return scenario


def queue_scenario(count):
    scenario = Scenario(rec.DEFAULT_BUILD)
    for index in range(count):
        scenario.add(MbistEntry(index, last_macro=0, address_bits=1, column_bits=0, memory_seed=7))
    return scenario


def idle_registers(scenario, locked):
    """Every readable register after the boot of the scenario, with no session running, no
    fault source set and an empty queue. EVENT_STATUS is left out."""
    boot = scenario.boot()
    values = dict(rec.REGISTER_RESET)
    del values[rec.REG_EVENT_STATUS]
    values[rec.REG_LOCK] = int(locked)
    values[rec.REG_BOOT_STATUS] = boot.boot_status()
    values[rec.REG_SESSION_STATUS] = rec.SESSION_IDLE
    values[rec.REG_BUDGET] = boot.config["budget"]
    values[rec.REG_RESET_POLICY] = boot.config["reset_policy"]
    values[rec.REG_QUIESCE_CFG] = rec.QUIESCE_CFG_LAYOUT.pack(
        debounce=boot.config["quiesce_debounce"], timeout=boot.config["quiesce_timeout"])
    values[rec.REG_CLOCK_CFG] = rec.CLOCK_CFG_LAYOUT.pack(
        lock_timeout=boot.config["lock_timeout"], clksel_timeout=boot.config["clksel_timeout"])
    values[rec.REG_FUSE_STATUS] = rec.FUSE_STATUS_LAYOUT.pack(done=1)
    values[rec.REG_TRIM_STATUS] = scenario.fuse_trim
    values[rec.REG_BUILD] = scenario.build.build_register()
    values[rec.REG_CAPTURE_TABLE0], values[rec.REG_CAPTURE_TABLE1] = boot.capture_registers()
    for address in rec.WRITE_ONLY_REGISTERS:
        values[address] = 0
    return values


# register model
class RegisterFile:
    """Register values over time. A write is known to take effect somewhere in a window of
    core cycles (one cycle for APB, the access window for the debug port), so a read returns
    one of the values that the register can have held during its own window."""

    def __init__(self, values, locked=False):
        self.history = {address: [(value, -1, -1)] for address, value in values.items()}
        self.locked = locked

    def error(self, address, write, strobe=0xF):
        """Whether the access is refused: True, False, or None where the specification leaves
        it open (a write to a read-only register)."""
        if address not in self.history:
            return True
        if not write:
            return False
        if address in WRITABLE:
            return strobe != 0xF or self.locked
        if address == rec.REG_SESSION_CTRL:
            return strobe != 0xF or self.locked
        if address == rec.REG_RQ_POP:
            return True
        if address in READ_ONLY_WRITES:
            return None
        raise ValueError(f"no rule for a write to {address:#x}")

    def write(self, address, value, first, last):
        self.history[address].append((value & WRITABLE[address], first, last))

    def allowed(self, address, first, last):
        if address not in self.history:
            return {0}
        history = self.history[address]
        start = max(i for i, (_, _, latest) in enumerate(history) if latest <= first)
        end = max(i for i, (_, earliest, _) in enumerate(history) if earliest <= last)
        return {value for value, _, _ in history[start:end + 1]}

    def final(self, address):
        return self.history[address][-1][0]


class KeySequence:
    """Key and lock rules, applied to register writes in the order the block takes them."""

    def __init__(self, locked=True):
        self.locked = locked
        self.armed = False
        self.fault = False

    def write(self, address, value, strobe=0xF):
        """Returns whether the write is refused."""
        if address == rec.REG_KEY:
            whole = strobe == 0xF
            if self.armed and whole and value == rec.KEY_SECOND:
                self.locked = False
                self.armed = False
            elif not self.armed and whole and value == rec.KEY_FIRST:
                self.armed = True
            else:
                self.fault = True
                self.armed = False
            return False
        if self.armed:
            self.fault = True
            self.armed = False
        if address == rec.REG_LOCK and value & 1:
            self.locked = True
            return False
        return self.locked


# apb with the wait states of each transfer
class TimedTransfer(Transfer):
    __slots__ = ("waits",)

    @property
    def ready(self):
        return self.cycle + 1 + self.waits


def watch_wait_states(bench):
    """Replaces the APB monitor, before power-on, by one that keeps the wait states of every
    transfer and accepts one or two of them."""
    apb = bench.apb
    dut = bench.dut

    async def monitor():
        psel = reader(dut.i_psel)
        while True:
            await FallingEdge(dut.i_clk)
            if not psel():
                await RisingEdge(dut.i_psel)
                await FallingEdge(dut.i_clk)
            if bench.core_in_reset:
                continue
            transfer = TimedTransfer()
            transfer.cycle = bench.cycle
            transfer.address = dut.i_paddr.value.to_unsigned()
            transfer.write = int(dut.i_pwrite.value)
            transfer.data = dut.i_pwdata.value.to_unsigned()
            transfer.strobe = dut.i_pstrb.value.to_unsigned()
            if int(dut.i_penable.value):
                bench.error(f"APB access phase without setup at {transfer.address:#x}")
            waits = 0
            while True:
                await FallingEdge(dut.i_clk)
                if not (int(dut.i_psel.value) and int(dut.i_penable.value)):
                    bench.error(f"APB master left transfer at {transfer.address:#x}")
                    break
                if int(dut.o_pready.value):
                    break
                waits += 1
                if waits > 4:
                    break
            if bench.core_in_reset:
                continue
            if waits not in (1, 2):
                bench.error(f"APB transfer at {transfer.address:#x} took {waits} wait states")
            transfer.waits = waits
            transfer.error = int(dut.o_pslverr.value)
            transfer.read_data = dut.o_prdata.value.to_unsigned()
            if transfer.error and not transfer.write and transfer.read_data:
                bench.error(f"APB read of {transfer.address:#x} with PSLVERR returned {transfer.read_data:#x}")
            apb.transfers.append(transfer)
            await RisingEdge(dut.i_clk)

    apb._monitor = monitor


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
    await bench.apb.read(address, error=address not in range(0, rec.REG_CAPTURE_TABLE1 + 4, 4))
    return await transfer_after(bench, count)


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
    for transfer in sorted((t for t in transfers if getattr(t, "waits", 1) == 2), key=lambda t: t.cycle):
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
        return (f"debug {kind} of {self.address:#x} (data {self.data:#x}, update at cycle {self.start}): "
                f"{status_name(self.status)}, data {self.read_data if self.read_data is None else hex(self.read_data)}")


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

    @staticmethod
    def power_on(dut, enable=1):
        """Pins at power-on, written before the first evaluation: TRST asserted, TCK low."""
        for name, value in (("i_tck", 0), ("i_tms", 1), ("i_tdi", 0), ("i_trst_n", 0), ("i_dbg_en", enable)):
            getattr(dut, name).value = Immediate(value)

    async def attach(self):
        await self.pins.trst()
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


def expect_result(problems, access, status, data=None):
    """One result against the model: the status, and the read data when done (0 otherwise)."""
    if access.status != status:
        problems.append(f"{access.describe()}, expected {status_name(status)}")
        return
    if status != debug.STATUS_DONE:
        problems.expect(access.read_data == 0, f"{access.describe()}, data not 0")
    elif data is not None:
        problems.expect(access.read_data == data, f"{access.describe()}, expected data {data:#x}")


async def start_bench(dut, seed, scenario, enable=1):
    Debugger.power_on(dut, enable)
    bench = Bench(dut, seed=seed)
    bench.unmeasured_counter_clocks()
    watch_wait_states(bench)
    scenario.configure(bench)
    await bench.power_on(fuse_trim=scenario.fuse_trim)
    debugger = Debugger(bench)
    await debugger.attach()
    return bench, debugger


async def key_state(bench, model, problems, what):
    """LOCK and the key-sequence source against the model, then the source is cleared. A
    locked block is unlocked for the clear and locked again."""
    locked = (await apb_read(bench, rec.REG_LOCK)).read_data & 1
    status = (await apb_read(bench, rec.REG_FAULT_STATUS)).read_data
    problems.expect(locked == int(model.locked), f"{what}: LOCK {locked}, model {int(model.locked)}")
    problems.expect(bool(status & KEY_FAULT) == model.fault,
                    f"{what}: key-sequence source {int(bool(status & KEY_FAULT))}, model {int(model.fault)}")
    if model.armed:
        problems.append(f"{what}: the case ends with the sequence armed")
    if locked:
        await bench.apb.write(rec.REG_KEY, rec.KEY_FIRST)
        await bench.apb.write(rec.REG_KEY, rec.KEY_SECOND)
    await bench.apb.write(rec.REG_FAULT_STATUS, KEY_FAULT)
    if locked:
        await bench.apb.lock()
    model.fault = False
    model.locked = bool(locked)


# test 1
def random_access(rng, owned, firmware):
    """(write, address, value, strobe) of one access of a random stream."""
    pick = rng.random()
    if pick < 0.35:
        address = rng.choice(owned)
        return True, address, rng.getrandbits(32) & WRITABLE[address], 0xF
    if pick < 0.78:
        return False, rng.choice(range(0, rec.REG_CAPTURE_TABLE1 + 4, 4)), 0, 0xF
    if pick < 0.86:
        return rng.random() < 0.5, rng.choice(BAD_ADDRESSES), rng.getrandbits(32), 0xF
    if pick < 0.90:
        return True, rec.REG_RQ_POP, rng.getrandbits(8), 0xF
    if pick < 0.94:
        return True, rec.REG_SESSION_CTRL, rng.getrandbits(5), 0xF
    if pick < 0.97 or not firmware:
        return True, rng.choice(READ_ONLY_WRITES), rng.getrandbits(32), 0xF
    address = rng.choice(owned)
    return True, address, rng.getrandbits(32) & WRITABLE[address], rng.choice((0x1, 0x3, 0x7, 0xE, 0xC))


async def firmware_stream(bench, registers, owned, rng, stop, log):
    while not stop:
        write, address, value, strobe = random_access(rng, owned, firmware=True)
        if address == rec.REG_EVENT_STATUS:
            continue
        if write:
            for _ in range(rng.randint(0, 3)):
                await RisingEdge(bench.dut.i_clk)
            transfer = await apb_write(bench, address, value, strobe)
            if registers.error(address, True, strobe) is False and not transfer.error:
                registers.write(address, value, transfer.ready + 1, transfer.ready + 1)
        else:
            transfer = await apb_read(bench, address)
        log.append((write, address, value, strobe, transfer))


async def debugger_stream(debugger, owned, rng, count):
    accesses = []
    for _ in range(count):
        write, address, value, _ = random_access(rng, owned, firmware=False)
        if address == rec.REG_EVENT_STATUS:
            continue
        accesses.append(await debugger.issue(debug.OP_WRITE if write else debug.OP_READ, address, value))
    await debugger.flush()
    return accesses


def check_firmware(problems, registers, log):
    for write, address, value, strobe, transfer in log:
        error = registers.error(address, write, strobe)
        kind = "write" if write else "read"
        if error is not None and transfer.error != int(error):
            problems.append(f"APB {kind} of {address:#x} at cycle {transfer.cycle}: PSLVERR {transfer.error}, "
                            f"model {int(error)}")
        if not write and not transfer.error:
            allowed = registers.allowed(address, transfer.ready, transfer.ready)
            if transfer.read_data not in allowed:
                problems.append(f"APB read of {address:#x} at cycle {transfer.cycle}: {transfer.read_data:#x}, "
                                f"model {sorted(hex(v) for v in allowed)}")


def settle_debugger(problems, registers, accesses):
    """Statuses of the debugger's stream, and its writes entered into the register history."""
    for access in accesses:
        error = registers.error(access.address, access.write)
        if access.status not in (debug.STATUS_DONE, debug.STATUS_ERROR):
            problems.append(f"{access.describe()}: lost or not answered in time")
            continue
        if error is not None and access.status != (debug.STATUS_ERROR if error else debug.STATUS_DONE):
            problems.append(f"{access.describe()}, model {'error' if error else 'done'}")
        if access.status == debug.STATUS_ERROR and access.read_data:
            problems.append(f"{access.describe()}: data with the error status")
        if access.write and access.status == debug.STATUS_DONE and access.address in WRITABLE:
            registers.write(access.address, access.data, access.start + 1, access.end)


def check_debugger_reads(problems, registers, accesses):
    for access in accesses:
        if access.write or access.status != debug.STATUS_DONE:
            continue
        allowed = registers.allowed(access.address, access.start, access.end)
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
    registers = RegisterFile(idle_registers(scenario, locked=False))
    firmware_rng = random.Random(511)
    debugger_rng = random.Random(512)
    firmware_log = []
    debug_accesses = []

    # two phases with the written registers swapped between the requesters
    for firmware_owns, debugger_owns in (OWNERS, OWNERS[::-1]):
        stop = []
        firmware = cocotb.start_soon(firmware_stream(bench, registers, firmware_owns, firmware_rng, stop, firmware_log))
        accesses = await debugger_stream(debugger, debugger_owns, debugger_rng, 40)
        stop.append(True)
        await firmware
        settle_debugger(problems, registers, accesses)
        debug_accesses += accesses
    check_firmware(problems, registers, firmware_log)
    check_debugger_reads(problems, registers, debug_accesses)

    # final values from both sides
    for address in sorted(registers.history):
        want = registers.final(address)
        seen = (await apb_read(bench, address)).read_data
        problems.expect(seen == want, f"final APB read of {address:#x}: {seen:#x}, model {want:#x}")
        access = await debugger.read(address)
        expect_result(problems, access, debug.STATUS_DONE, want)
    await debugger.expect_quiet("after the streams")

    transfers = [t for _, _, _, _, t in firmware_log]
    doubled = [t for t in transfers if t.waits == 2]
    unmatched = unmatched_double_waits(transfers, debug_accesses)
    problems.expect(not unmatched, f"APB transfers with two wait states and no debug access taken in their first "
                                   f"access cycle: cycles {[t.cycle for t in unmatched[:5]]}")
    problems.expect(doubled, "no APB transfer met a debug access")
    log.info("%d APB transfers (%d with two wait states), %d debug accesses", len(transfers), len(doubled),
             len(debug_accesses))
    debugger.finish(problems)
    offline.conclude(bench, problems)


# test 2
async def run_key_steps(bench, debugger, model, steps, problems, what):
    for requester, write, address, value in steps:
        if not write:
            access = await debugger.read(address)
            expect_result(problems, access, debug.STATUS_DONE, rec.REGISTER_RESET.get(address))
            continue
        refused = model.write(address, value)
        if requester == "apb":
            transfer = await apb_write(bench, address, value)
            problems.expect(transfer.error == int(refused), f"{what}: APB write of {address:#x}: PSLVERR "
                                                            f"{transfer.error}, model {int(refused)}")
        else:
            access = await debugger.write(address, value)
            status = debug.STATUS_ERROR if refused else debug.STATUS_DONE
            if access.status != status:
                problems.append(f"{what}: {access.describe()}, model {status_name(status)}")


KEY_CASES = (
    ("debug write between the keys", True, [
        ("apb", True, rec.REG_KEY, rec.KEY_FIRST),
        ("debug", True, rec.REG_BUDGET, 0x123),
        ("apb", True, rec.REG_KEY, rec.KEY_SECOND),
    ]),
    ("debug read between the keys", True, [
        ("apb", True, rec.REG_KEY, rec.KEY_FIRST),
        ("debug", False, rec.REG_ID, 0),
        ("apb", True, rec.REG_KEY, rec.KEY_SECOND),
    ]),
    ("first key from APB, second from the debug port", True, [
        ("apb", True, rec.REG_KEY, rec.KEY_FIRST),
        ("debug", True, rec.REG_KEY, rec.KEY_SECOND),
    ]),
    ("first key from the debug port, second from APB", True, [
        ("debug", True, rec.REG_KEY, rec.KEY_FIRST),
        ("apb", True, rec.REG_KEY, rec.KEY_SECOND),
    ]),
    ("first key from both", True, [
        ("apb", True, rec.REG_KEY, rec.KEY_FIRST),
        ("debug", True, rec.REG_KEY, rec.KEY_FIRST),
        ("apb", True, rec.REG_KEY, rec.KEY_SECOND),
    ]),
    ("debug write between the keys while unlocked", False, [
        ("apb", True, rec.REG_KEY, rec.KEY_FIRST),
        ("debug", True, rec.REG_RQ_THRESHOLD, 9),
        ("apb", True, rec.REG_KEY, rec.KEY_SECOND),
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
    model = KeySequence(locked=True)
    budget = idle_registers(scenario, locked=True)[rec.REG_BUDGET]
    threshold = 0

    for what, locked, steps in KEY_CASES:
        if not locked and model.locked:
            await bench.apb.unlock()
            model.locked = False
        elif locked and not model.locked:
            await bench.apb.lock()
            model.locked = True
        await run_key_steps(bench, debugger, model, steps, problems, what)
        await key_state(bench, model, problems, what)
        for _, write, address, value in steps:
            if write and address == rec.REG_RQ_THRESHOLD and not locked:
                threshold = value
    problems.expect((await apb_read(bench, rec.REG_BUDGET)).read_data == budget, "BUDGET changed by a refused write")
    problems.expect((await apb_read(bench, rec.REG_RQ_THRESHOLD)).read_data == threshold, "RQ_THRESHOLD")

    # a debug write against the second key write
    if not model.locked:
        await bench.apb.lock()
        model.locked = True
    orders = {"debug first": 0, "apb first": 0}
    for offset in range(0, 20):
        value = offset + 1
        await bench.apb.write(rec.REG_KEY, rec.KEY_FIRST)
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

        locked = (await apb_read(bench, rec.REG_LOCK)).read_data & 1
        fault = bool((await apb_read(bench, rec.REG_FAULT_STATUS)).read_data & KEY_FAULT)
        seen_threshold = (await apb_read(bench, rec.REG_RQ_THRESHOLD)).read_data
        seen = (access.status, locked, fault, seen_threshold)
        debug_first = (debug.STATUS_ERROR, 1, True, threshold)
        apb_first = (debug.STATUS_DONE, 0, False, value)
        what = (f"offset {offset}: debug update at cycle {access.start}, APB setup at {transfer.cycle} "
                f"with {transfer.waits} wait states")
        # the APB write is taken in the cycle before its o_pready
        if seen == debug_first:
            orders["debug first"] += 1
            problems.expect(access.start + TAKEN_AFTER_UPDATE[0] < transfer.ready - 1,
                            f"{what}: the debug write was taken first though it came later")
        elif seen == apb_first:
            orders["apb first"] += 1
            threshold = value
            problems.expect(transfer.waits == 1, f"{what}: APB went first and still took two wait states")
            problems.expect(access.start + TAKEN_AFTER_UPDATE[1] > transfer.ready - 1,
                            f"{what}: the APB write was taken first though the debug write came earlier")
        else:
            problems.append(f"{what}: (status, LOCK, key fault, RQ_THRESHOLD) {seen}, model {debug_first} "
                            f"or {apb_first}")
        model = KeySequence(locked=bool(locked))
        model.fault = fault
        await key_state(bench, model, problems, what)
        if not model.locked:
            await bench.apb.lock()
            model.locked = True
    problems.expect(all(orders.values()), f"orders seen {orders}")
    log.info("orders of the meeting writes %s", orders)
    await debugger.expect_quiet("after the key cases")
    debugger.finish(problems)
    offline.conclude(bench, problems)


# test 3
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
        if access.status not in (debug.STATUS_DONE, debug.STATUS_ERROR):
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
                # the port monitors see APB alone, so the debugger's records are handed to them
                self.bench.monitors._take_record(record)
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

    # both at once, firmware pausing before each read for up to a third of a debug access
    firmware.rng = random.Random(531)
    firmware.pause = (0, 150)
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


# test 4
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
    model = KeySequence(locked=True)

    # held low
    dut.i_dbg_en.value = 0
    await bench.cycles(8)
    await debugger.select(debug.IR_IDCODE)
    idcode = await debugger.pins.dr_scan(0, debug.IDCODE_W)
    problems.expect(idcode == debug.IDCODE_DEFAULT, f"IDCODE {idcode:#x} with i_dbg_en low")
    await debugger.expect_quiet("with i_dbg_en low")
    expect_result(problems, await debugger.read(rec.REG_ID), debug.STATUS_DISABLED)
    await bench.apb.write(rec.REG_KEY, rec.KEY_FIRST)
    model.write(rec.REG_KEY, rec.KEY_FIRST)
    expect_result(problems, await debugger.write(rec.REG_BUDGET, 0x55), debug.STATUS_DISABLED)
    await bench.apb.write(rec.REG_KEY, rec.KEY_SECOND)
    model.write(rec.REG_KEY, rec.KEY_SECOND)
    await key_state(bench, model, problems, "disabled debug write between the keys")
    expect_result(problems, await debugger.write(rec.REG_RQ_THRESHOLD, 0x21), debug.STATUS_DISABLED)
    expect_result(problems, await debugger.write(rec.REG_LOCK, 1), debug.STATUS_DISABLED)
    problems.expect((await apb_read(bench, rec.REG_RQ_THRESHOLD)).read_data == 0, "RQ_THRESHOLD written while disabled")
    problems.expect((await apb_read(bench, rec.REG_LOCK)).read_data == 0, "LOCK written while disabled")
    dut.i_dbg_en.value = 1
    await bench.cycles(8)
    expect_result(problems, await debugger.read(rec.REG_ID), debug.STATUS_DONE, rec.ID_VALUE)

    # chattering around each access
    rng = random.Random(541)
    outcomes = {debug.STATUS_DONE: 0, debug.STATUS_DISABLED: 0}
    threshold = 0
    for trial in range(24):
        kind = trial % 3
        if kind == 2:
            await bench.apb.lock()
            model.locked = True
        running = [True]
        task = cocotb.start_soon(chatter(dut, rng, running))
        if kind == 0:
            access = await debugger.read(rec.REG_ID)
        elif kind == 1:
            value = trial + 1
            access = await debugger.write(rec.REG_RQ_THRESHOLD, value)
        else:
            access = await debugger.write(rec.REG_KEY, rec.KEY_FIRST)
        running.clear()
        await task
        dut.i_dbg_en.value = 1
        what = f"trial {trial}"
        if access.status not in outcomes:
            problems.append(f"{what}: {access.describe()}, expected done or disabled")
            continue
        outcomes[access.status] += 1
        if kind == 0:
            expect_result(problems, access, access.status, rec.ID_VALUE)
        elif kind == 1:
            if access.status == debug.STATUS_DONE:
                threshold = value
            seen = (await apb_read(bench, rec.REG_RQ_THRESHOLD)).read_data
            problems.expect(seen == threshold, f"{what}: {access.describe()}, RQ_THRESHOLD {seen:#x}, "
                                               f"model {threshold:#x}")
        else:
            if access.status == debug.STATUS_DONE:
                model.write(rec.REG_KEY, rec.KEY_FIRST)
            model.write(rec.REG_KEY, rec.KEY_SECOND)
            await apb_write(bench, rec.REG_KEY, rec.KEY_SECOND)
            await key_state(bench, model, problems, f"{what}: {access.describe()}")
            if model.locked:
                await bench.apb.unlock()
                model.locked = False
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
    predicts."""
    scenario = bypass_scenario()
    bench, debugger = await start_bench(dut, 55, scenario)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 5_000)
    await bench.apb.unlock()
    problems = Problems()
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
    expect_result(problems, access, debug.STATUS_DONE)
    problems.expect((await apb_read(bench, rec.REG_RQ_THRESHOLD)).read_data == 0x2A, "RQ_THRESHOLD after the write")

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
    expect_result(problems, access, debug.STATUS_DONE)
    problems.expect((await apb_read(bench, rec.REG_RQ_THRESHOLD)).read_data == 0x55,
                    "RQ_THRESHOLD after a write shifted in with TCK stopped")

    # shift-ir stopped high, then a read of what the write left
    captured = await shift_with_stops(pins, debug.IR_DBG_CTRL, tapmodel.IR_LENGTH, tapmodel.SHIFT_IR, {2: "high", 4: "low"},
                                      rng, problems)
    problems.expect(captured == tapmodel.IR_CAPTURE, f"IR capture {captured:#07b}")
    await pins.goto(tapmodel.IDLE)
    debugger.instruction = debug.IR_DBG_CTRL
    captured = await pins.dr_scan(0, debug.CTRL_W)
    problems.expect(captured == debug.pack_ctrl_capture(), f"DBG_CTRL {captured:#x}, model {debug.pack_ctrl_capture():#x}")
    expect_result(problems, await debugger.read(rec.REG_RQ_THRESHOLD), debug.STATUS_DONE, 0x55)

    # pause-dr, left through Exit2-DR without a shift, so the captured operation 0 starts nothing
    access = await debugger.issue(debug.OP_READ, rec.REG_ID)
    await pins.goto(tapmodel.PAUSE_DR)
    await wiggle(dut, rng, 400, problems, "Pause-DR")
    await pins.goto(tapmodel.UPDATE_DR)
    await pins.idle(1)
    await debugger.flush()
    expect_result(problems, access, debug.STATUS_DONE, rec.ID_VALUE)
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


async def key_outcome(bench, problems, access, what):
    """After a debug write of the first key, a second key from APB unlocks exactly when the
    debug write was performed."""
    await apb_write(bench, rec.REG_KEY, rec.KEY_SECOND)
    model = KeySequence(locked=True)
    if access.status == debug.STATUS_DONE:
        model.write(rec.REG_KEY, rec.KEY_FIRST)
    model.write(rec.REG_KEY, rec.KEY_SECOND)
    locked = (await apb_read(bench, rec.REG_LOCK)).read_data & 1
    fault = bool((await apb_read(bench, rec.REG_FAULT_STATUS)).read_data & KEY_FAULT)
    problems.expect((locked, fault) == (int(model.locked), model.fault),
                    f"{what}: {access.describe()}, then LOCK {locked} and key fault {int(fault)}, model "
                    f"{int(model.locked)} and {int(model.fault)}")


def allowed_statuses(delay, early, late):
    if delay <= early:
        return (debug.STATUS_RESET,)
    if delay >= late:
        return (debug.STATUS_DONE,)
    return debug.STATUS_RESET, debug.STATUS_DONE


async def after_boot(bench, debugger, problems, what, level):
    """Debug accesses once the boot that follows a core reset is over."""
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 100_000)
    expect_result(problems, await debugger.read(rec.REG_ID), debug.STATUS_DONE, rec.ID_VALUE)
    expect_result(problems, await debugger.read(rec.REG_LOCK), debug.STATUS_DONE, 1)
    status = rec.RQ_STATUS_LAYOUT.pack(level=level, empty=int(level == 0))
    expect_result(problems, await debugger.read(rec.REG_RQ_STATUS), debug.STATUS_DONE, status)
    await debugger.expect_quiet(what)


async def apb_drain(bench, problems):
    records = []
    for _ in range(rec.RQ_DEPTH + 1):
        status = rec.RQ_STATUS_LAYOUT.unpack((await apb_read(bench, rec.REG_RQ_STATUS)).read_data)
        if status["empty"]:
            return records
        words = [(await apb_read(bench, rec.REG_RQ_DATA0 + 4 * i)).read_data for i in range(4)]
        transfer = await apb_write(bench, rec.REG_RQ_POP, rec.RQ_POP_LAYOUT.pack(sequence=status["sequence"]))
        problems.expect(not transfer.error, f"pop of record {status['sequence']} refused")
        records.append(rec.ResultRecord.unpack(sum(word << (32 * i) for i, word in enumerate(words))))
    problems.append("the result queue did not drain")
    return records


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
        what = f"reset at edge {delay} after the update"
        log.info("%s: %s", what, access.describe())
        allowed = allowed_statuses(delay, 3, RESULT_TAKEN_CYCLES)
        problems.expect(access.status in allowed, f"{what}: {access.describe()}, allowed "
                                                  f"{[status_name(s) for s in allowed]}")
        if not write and access.status in (debug.STATUS_DONE, debug.STATUS_RESET):
            expect_result(problems, access, access.status, rec.ID_VALUE)
        problems.expect(queue == empty, f"{what}: RQ_STATUS {queue:#x} right after the reset, model {empty:#x}")
        problems.expect(locked == 1, f"{what}: LOCK {locked} right after the reset")
        if write:
            # the first key is gone with the reset whatever the answer
            access.status = debug.STATUS_RESET
            await key_outcome(bench, problems, access, what)
        await after_boot(bench, debugger, problems, what, level)

    records = await apb_drain(bench, problems)
    problems += compare(records, scenario.expected(bench))
    debugger.finish(problems)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=300_000 * CYCLE_NS, timeout_unit="ns")
async def debug_access_at_reset_release(dut):
    """A first key write from the debug port whose update edge falls at a range of offsets
    around the end of a core reset, down to the first cycle after it: a request raised during
    the reset gets the reset status and is not performed, a later one is served, and the
    second key from APB unlocks exactly when the write was performed."""
    scenario = bypass_scenario()
    bench, debugger = await start_bench(dut, 57, scenario)
    await offline.wait_boot(bench, 20_000)
    problems = Problems()
    hold = 48
    outcomes = {}

    for offset in (-40, -8, -4, -3, -2, -1, 0, 1, 2, 3, 4, 8):
        access = await debugger.load(debug.OP_WRITE, rec.REG_KEY, rec.KEY_FIRST)
        reset = cocotb.start_soon(bench.core_reset(hold))
        await RisingEdge(dut.i_clk)
        # i_rst_n rises just after edge release, so edge release + 1 is the first out of reset
        release = bench.cycle + hold
        await bench.cycles(hold + offset - HALF_TCK_CYCLES)
        await Timer(1, "ns")
        edges = IDLE_EDGES + max(0, -offset) // 8 + 2
        await answer_after_reset(debugger, edges)
        await reset

        delay = access.start - release
        what = f"update {delay} cycles after the last cycle in reset"
        log.info("%s: %s", what, access.describe())
        outcomes[delay] = status_name(access.status)
        allowed = allowed_statuses(delay, -4, 4)
        problems.expect(access.status in allowed, f"{what}: {access.describe()}, allowed "
                                                  f"{[status_name(s) for s in allowed]}")
        await key_outcome(bench, problems, access, what)
    log.info("answers by update offset %s", outcomes)

    await after_boot(bench, debugger, problems, "after the last reset", 0)
    debugger.finish(problems)
    offline.conclude(bench, problems)
