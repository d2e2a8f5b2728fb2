from cocotb.clock import Clock
from cocotb.triggers import ValueChange

from model import march
from model import records as rec

from .bench import PLL_OBS_PERIOD_PS
from .memory import REPAIR_BITS, REPAIR_MASK, MemoryBank
from .ports import reader
from .scan import ScanBank, bits


class HeldScanBank(ScanBank):
    """Scan bank whose capture-done the test can hold back for chosen captures.

    Captures are numbered per partition from 0 since power-on, over every run. A held capture
    raises no capture-done until release() or its own delay."""

    def __init__(self, bench):
        super().__init__(bench)
        self.holds = {}
        self.held = {}

    def hold(self, partition, number, delay=None):
        """Hold capture `number` of a partition; with a delay, capture-done rises that many cycles
        after the request."""
        self.holds[(partition, number)] = delay

    def release(self, partition, cycle=None):
        cycle = self.bench.cycle + 1 if cycle is None else cycle
        self._schedule(cycle, "done", partition, 1)
        self.held.pop(partition, None)

    def _sample_capture(self, s):
        rising = s.cap_req & ~self.prev_cap_req
        saved = {}
        for partition in bits(rising):
            key = (partition, len(self.captures[partition]))
            if key not in self.holds or self.cap_state[partition] != "idle":
                continue
            delay = self.holds.pop(key)
            saved[partition] = self.cap_mode[partition]
            self.cap_mode[partition] = "held"
            self.held[partition] = s.cycle
            if delay is not None:
                self._schedule(s.cycle + delay, "done", partition, 1)
        super()._sample_capture(s)
        for partition, mode in saved.items():
            self.cap_mode[partition] = mode


class SpareDefectMacro(march.Macro):
    """Macro whose spare cells have stuck bits: column_defects maps a spare column slot to the
    value it always reads, row_defects maps a spare row slot to (bit, value)."""

    def __init__(self, *args, column_defects=None, row_defects=None, **kwargs):
        self.column_defects = dict(column_defects or {})
        self.row_defects = dict(row_defects or {})
        super().__init__(*args, **kwargs)

    def read(self, address):
        data = super().read(address)
        slot = self._row_slot(address)
        if slot is not None and slot in self.row_defects:
            bit, value = self.row_defects[slot]
            data = (data & ~(1 << bit)) | (value << bit)
        for slot, bit in enumerate(self.repair.columns):
            if bit is not None and slot in self.column_defects:
                data = (data & ~(1 << bit)) | (self.column_defects[slot] << bit)
        return data


class LateFaultMacro(march.Macro):
    """Macro whose `late` faults appear once a repair word other than its first is applied,
    that is between the two runs of a test that allocated a repair."""

    def __init__(self, *args, late=(), **kwargs):
        self.late = list(late)
        super().__init__(*args, **kwargs)
        self.first_repair = (list(self.repair.rows), list(self.repair.columns))

    def apply_repair(self, repair):
        super().apply_repair(repair)
        if self.late and (repair.rows, repair.columns) != self.first_repair:
            self.inject(*self.late)
            self.late = []


class FactoryMemoryBank(MemoryBank):
    """Memory bank that builds chosen macros with a factory, and logs every chain update with
    the 62-bit repair words it loads."""

    def __init__(self, bench):
        super().__init__(bench)
        self.update_words = [[] for _ in range(rec.NUM_GROUPS)]
        self.op_limit = 0
        self.ops = [[] for _ in range(rec.NUM_GROUPS)]

    def _access(self, s):
        super()._access(s)
        if not self.op_limit:
            return
        write = self.write_port()
        select = self.select_port()
        address = self.address_port()
        for group in bits(s.mem_en):
            if len(self.ops[group]) >= self.op_limit:
                continue
            we = write >> group & 1
            self.ops[group].append(
                (
                    s.cycle,
                    (select >> (4 * group)) & 0xF,
                    (address >> (rec.MEM_ADDR_WIDTH * group)) & ((1 << rec.MEM_ADDR_WIDTH) - 1),
                    we,
                    self.wdata_ports[group]() if we else None,
                )
            )

    def _chain(self, s):
        super()._chain(s)
        for group in bits(s.rep_update):
            words = [(self.chain[group] >> (REPAIR_BITS * number)) & REPAIR_MASK for number in range(rec.GROUP_MACROS)]
            self.update_words[group].append((s.cycle, words))


def model_outcome(entry, scenario, factories=None, build=rec.DEFAULT_BUILD):
    """MbistEntry.outcome with macros from factories, so the model sees the same special macros
    as the bench."""
    return entry.outcome(scenario, build, factories)


class GatedPll:
    """The PLL observation clock runs only from lock until the PLL request falls, as a PLL that
    is powered only while requested. Call stop_now() once after power-on."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.running = False
        self.starts = []
        self.stops = []
        self.clock = None

    async def stop_now(self):
        # a short reset followed by a stopped clock leaves the domain in reset and its running flag low
        await self.bench.domain_reset("pll", cycles=2)
        self.bench.clocks["pll"].stop()
        self.bench.start_task(self._watch_lock())
        self.bench.start_task(self._watch_request())

    async def _watch_lock(self):
        while True:
            await ValueChange(self.dut.i_pll_lock)
            if int(self.dut.i_pll_lock.value) and not self.running and int(self.dut.o_pll_req.value):
                self.clock = Clock(self.dut.i_pll_obs_clk, PLL_OBS_PERIOD_PS, unit="ps")
                self.clock.start(start_high=False)
                self.running = True
                self.starts.append(self.bench.cycle)

    async def _watch_request(self):
        while True:
            await ValueChange(self.dut.o_pll_req)
            if not int(self.dut.o_pll_req.value) and self.running:
                self.clock.stop()
                self.running = False
                self.stops.append(self.bench.cycle)


class SignalLog:
    """Every change of chosen ports as (cycle, value), dated by the falling edge of i_clk that
    first sees it, so an input shows in the cycle at whose end the design samples it."""

    def __init__(self, bench, names):
        self.bench = bench
        self.names = list(names)
        self.handles = {name: getattr(bench.dut, name) for name in self.names}
        self.changes = {name: [] for name in self.names}
        self.last = {}

    def start(self):
        for name, handle in self.handles.items():
            self._record(name, reader(handle))
            self.bench.start_task(self._watch(name, handle))
        return self

    def _record(self, name, read):
        value = read()
        if self.last.get(name) != value:
            self.last[name] = value
            self.changes[name].append((self.bench.sample_cycle(), value))

    async def _watch(self, name, handle):
        read = reader(handle)
        change = ValueChange(handle)
        while True:
            await change
            self._record(name, read)

    def bit_changes(self, name, bit=0, since=0):
        """Changes of one bit as (cycle, value), from cycle `since` on; the first sample is the
        starting level, not a change."""
        result = []
        previous = None
        for cycle, value in self.changes[name]:
            level = value >> bit & 1
            if previous is not None and level != previous and cycle >= since:
                result.append((cycle, level))
            previous = level
        return result

    def edges(self, name, bit=0, level=1, since=0):
        """Cycles in which a bit became `level`."""
        return [cycle for cycle, value in self.bit_changes(name, bit, since) if value == level]

    def value_at(self, name, cycle):
        value = None
        for changed, level in self.changes[name]:
            if changed > cycle:
                break
            value = level
        return value
