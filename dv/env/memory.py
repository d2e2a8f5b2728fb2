import heapq
import random

from cocotb.handle import Immediate

from model import march
from model import records as rec

from .ports import reader
from .scan import bits

REPAIR_BITS = 62
REPAIR_MASK = (1 << REPAIR_BITS) - 1
CHAIN_BITS = REPAIR_BITS * rec.GROUP_MACROS


class MemoryBank:
    """Memory groups of 16 collared SRAM macros (march.Macro) with programmed read latency,
    injected faults, and the soft-repair chain whose update loads the collars' repair words.
    The collar repair words live as long as the testbench, like a power-on reset."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        count = rec.NUM_GROUPS
        self.macros = [[None] * rec.GROUP_MACROS for _ in range(count)]
        self.geometry = [None] * count
        self.latency = [1] * count
        self.faults = {}
        self.active = [[rec.Repair.empty(g * rec.GROUP_MACROS + m) for m in range(rec.GROUP_MACROS)] for g in range(count)]
        self.chain = [0] * count
        self.chain_shifts = [0] * count
        self.updates = [[] for _ in range(count)]
        self.boot_chain = [None] * count
        self.reads = [0] * count
        self.writes = [0] * count
        self.first_access = [None] * count
        self.last_access = [None] * count
        self.macro_access = {}
        self.rdata = [0] * count
        self.rdata_dirty = set()
        self.delivered = set()
        self._pending = []
        self._sequence = 0
        self.rng = random.Random(f"memory {bench.seed}")
        dut = self.dut
        self.rdata_ports = [dut.i_mem_rdata[group] for group in range(count)]
        self.wdata_ports = [reader(dut.o_mem_wdata[group]) for group in range(count)]
        self.test_port = reader(dut.o_mem_test)
        self.write_port = reader(dut.o_mem_we)
        self.select_port = reader(dut.o_mem_sel)
        self.address_port = reader(dut.o_mem_addr)
        self.chain_port = reader(dut.o_rep_data)

    def configure(self, group, address_bits, column_bits=0, latency=1, faults=None, seed=None):
        """Macro geometry and read latency of a group as its test record programs them."""
        self.geometry[group] = (address_bits, column_bits, seed if seed is not None else self.bench.seed + group)
        self.latency[group] = latency
        self.macros[group] = [None] * rec.GROUP_MACROS
        for (g, m), fault_list in list(self.faults.items()):
            if g == group:
                del self.faults[(g, m)]
        for macro, fault_list in (faults or {}).items():
            self.faults[(group, macro)] = list(fault_list)

    def macro(self, group, number):
        macro = self.macros[group][number]
        if macro is None:
            address_bits, column_bits, seed = self.geometry[group]
            macro = self.macro_factory(group, number)(
                address_bits,
                column_bits=column_bits,
                repair=self.active[group][number],
                seed=seed * 31 + number,
            )
            macro.inject(*self.faults.get((group, number), ()))
            self.macros[group][number] = macro
        return macro

    def macro_factory(self, group, number):
        return march.Macro

    def on_core_reset(self):
        # the controller reloads every chain from its first bit after a cold restart
        self.chain_shifts = [0] * rec.NUM_GROUPS
        self.boot_chain = [None] * rec.NUM_GROUPS

    def next_drive(self):
        """First cycle in which read data changes, None if nothing is pending."""
        if self.delivered or self.rdata_dirty:
            return self.bench.cycle + 1
        return self._pending[0][0] if self._pending else None

    def drive(self):
        now = self.bench.cycle
        fresh = set()
        while self._pending and self._pending[0][0] <= now:
            due, _, group, data = heapq.heappop(self._pending)
            if due < now:
                self.bench.error(f"group {group} read data missed its cycle")
            self.rdata[group] = data
            fresh.add(group)
            self.rdata_dirty.add(group)
        # data is valid for exactly its own cycle
        for group in self.delivered - fresh:
            self.rdata[group] = self.rng.getrandbits(rec.MEM_DATA_WIDTH)
            self.rdata_dirty.add(group)
        self.delivered = fresh
        for group in self.rdata_dirty:
            self.rdata_ports[group].value = Immediate(self.rdata[group])
        self.rdata_dirty.clear()

    def sample(self, s):
        if s.mem_en:
            self._access(s)
        if s.rep_shift or s.rep_update:
            self._chain(s)
        if s.in_reset:
            self.on_core_reset()

    def _access(self, s):
        bench = self.bench
        enable = s.mem_en
        test = self.test_port()
        write = self.write_port() & enable
        select = self.select_port()
        address = self.address_port()
        if enable & ~test:
            bench.error(f"memory access {enable & ~test:#06x} with the collars out of test mode")
        if enable & s.part_rst:
            bench.error(f"memory access {enable & s.part_rst:#06x} to groups whose partition is in reset")
        for group in bits(enable):
            if self.first_access[group] is None:
                self.first_access[group] = s.cycle
            self.last_access[group] = s.cycle
            if self.geometry[group] is None:
                bench.error(f"access to group {group} without a memory model")
                continue
            number = (select >> (4 * group)) & 0xF
            self.macro_access[(group, number)] = s.cycle
            word_address = (address >> (rec.MEM_ADDR_WIDTH * group)) & ((1 << rec.MEM_ADDR_WIDTH) - 1)
            macro = self.macro(group, number)
            if word_address >= macro.words:
                bench.error(f"group {group} macro {number} address {word_address:#x} outside the macro")
                continue
            if write >> group & 1:
                self.writes[group] += 1
                macro.write(word_address, self.wdata_ports[group]())
            else:
                self.reads[group] += 1
                self._sequence += 1
                due = s.cycle + self.latency[group]
                heapq.heappush(self._pending, (due, self._sequence, group, macro.read(word_address)))

    def _chain(self, s):
        bench = self.bench
        if s.rep_shift & s.rep_update:
            bench.error(f"repair chain shift and update in one cycle {s.rep_shift & s.rep_update:#06x}")
        if s.rep_shift:
            data = self.chain_port()
            for group in bits(s.rep_shift):
                self.chain[group] = (self.chain[group] >> 1) | ((data >> group & 1) << (CHAIN_BITS - 1))
                self.chain_shifts[group] += 1
        for group in bits(s.rep_update):
            if self.chain_shifts[group] != CHAIN_BITS:
                bench.error(f"group {group} repair update after {self.chain_shifts[group]} shifts")
            self.chain_shifts[group] = 0
            self.updates[group].append(s.cycle)
            if self.boot_chain[group] is None:
                self.boot_chain[group] = self.chain[group]
            for number in range(rec.GROUP_MACROS):
                repair = rec.Repair.unpack((self.chain[group] >> (REPAIR_BITS * number)) & REPAIR_MASK)
                repair.macro = group * rec.GROUP_MACROS + number
                self.active[group][number] = repair
                if self.macros[group][number] is not None:
                    self.macros[group][number].apply_repair(repair)
