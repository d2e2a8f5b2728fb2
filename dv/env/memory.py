import heapq
import random
from collections import Counter

from cocotb.handle import Immediate

from model import march
from model import records as rec

from .collar_rules import broken_rules
from .ports import SEARCH_INPUTS, TWO_PORT_OUTPUTS, has_ports, reader
from .scan import bits

REPAIR_BITS = 62
REPAIR_MASK = (1 << REPAIR_BITS) - 1
CHAIN_BITS = REPAIR_BITS * rec.GROUP_MACROS


INDEX_MASK = (1 << rec.MEM_ADDR_WIDTH) - 1
CLASS_NAMES = {rec.MACRO_SRAM: "SRAM", rec.MACRO_REGFILE: "register file", rec.MACRO_TCAM: "TCAM"}


class MemoryBank:
    """Memory groups of 16 collared macros with programmed read latency, injected faults, and the
    soft-repair chain whose update loads the collars' repair words. Each position holds a model of
    its class (march.Macro, regfile.RegisterFile, tcam.Tcam) from the class table. The collar
    repair words live as long as the testbench, like a power-on reset."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        count = rec.NUM_GROUPS
        self.set_classes(rec.MACRO_CLASS_DEFAULT)
        self.factories = {}
        self.macros = [[None] * rec.GROUP_MACROS for _ in range(count)]
        self.geometry = [None] * count
        self.widths = [rec.MEM_DATA_WIDTH] * count
        self.latency = [1] * count
        self.faults = {}
        self.active = [[rec.Repair.empty(g * rec.GROUP_MACROS + m) for m in range(rec.GROUP_MACROS)] for g in range(count)]
        self.chain = [0] * count
        self.chain_shifts = [0] * count
        self.updates = [[] for _ in range(count)]
        self.boot_chain = [None] * count
        self.reads = [0] * count
        self.writes = [0] * count
        self.searches = [0] * count
        self.first_access = [None] * count
        self.last_access = [None] * count
        self.macro_access = {}
        self.macro_first = {}
        self.macro_last_result = {}
        self.macro_strobes = Counter()
        self.most_groups = 0
        self.rdata = [0] * count
        self.rdata_dirty = set()
        self.results = [(0, 0, 0)] * count
        self.results_dirty = set()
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
        # a netlist from before the register file and TCAM ports has none of them
        self.two_port = has_ports(dut, TWO_PORT_OUTPUTS + SEARCH_INPUTS)
        if self.two_port:
            self.rd_port = reader(dut.o_mem_rd)
            self.rd_address_port = reader(dut.o_mem_rd_addr)
            self.plane_port = reader(dut.o_mem_plane)
            self.search_port = reader(dut.o_mem_search)
            self.hit_port = dut.i_mem_hit
            self.multi_hit_port = dut.i_mem_multi_hit
            self.index_ports = [dut.i_mem_hit_index[group] for group in range(count)]
            self.index_width = len(self.index_ports[0])
            self.hit_port.value = Immediate(0)
            self.multi_hit_port.value = Immediate(0)
            dut.i_mem_hit_index.value = Immediate(0)

    def configure(self, group, address_bits, column_bits=0, latency=1, faults=None, seed=None,
                  data_width=rec.MEM_DATA_WIDTH):
        """Macro geometry, read latency and key width of a group as its test record programs them,
        and the faults of its macros by position."""
        self.geometry[group] = (address_bits, column_bits, seed if seed is not None else self.bench.seed + group)
        self.widths[group] = data_width
        self.latency[group] = latency
        self.macros[group] = [None] * rec.GROUP_MACROS
        for (g, m), fault_list in list(self.faults.items()):
            if g == group:
                del self.faults[(g, m)]
        for macro, fault_list in (faults or {}).items():
            self.faults[(group, macro)] = list(fault_list)

    def set_classes(self, classes):
        """The class table of a build, MACRO_CLASS as an int; macros already built are kept."""
        self.classes = classes
        self.group_classes = [rec.group_classes(group, classes) for group in range(rec.NUM_GROUPS)]

    def macro_class(self, group, number):
        return self.group_classes[group][number]

    def macro(self, group, number):
        macro = self.macros[group][number]
        if macro is None:
            address_bits, column_bits, seed = self.geometry[group]
            macro = march.new_macro(
                self.macro_class(group, number),
                address_bits,
                column_bits,
                self.widths[group],
                self.active[group][number],
                seed * 31 + number,
                self.faults.get((group, number), ()),
                self.macro_factory(group, number),
            )
            self.macros[group][number] = macro
        return macro

    def macro_factory(self, group, number):
        """The model class of a position: a factory set for it, else the model of its class."""
        return self.factories.get((group, number)) or march.macro_model(self.macro_class(group, number))

    def on_core_reset(self):
        # the controller reloads every chain from its first bit after a cold restart
        self.chain_shifts = [0] * rec.NUM_GROUPS
        self.boot_chain = [None] * rec.NUM_GROUPS

    def next_drive(self):
        """First cycle in which read data or a search result changes, None if nothing is pending."""
        if self.delivered or self.rdata_dirty or self.results_dirty:
            return self.bench.cycle + 1
        return self._pending[0][0] if self._pending else None

    def drive(self):
        now = self.bench.cycle
        fresh = set()
        while self._pending and self._pending[0][0] <= now:
            due, _, group, search, value = heapq.heappop(self._pending)
            if due < now:
                self.bench.error(f"group {group} read data missed its cycle")
            if search:
                self.results[group] = value
                self.results_dirty.add(group)
            else:
                self.rdata[group] = value
                self.rdata_dirty.add(group)
            fresh.add(group)
        # data and search results are valid for exactly their own cycle
        for group in self.delivered - fresh:
            self.rdata[group] = self.rng.getrandbits(rec.MEM_DATA_WIDTH)
            self.rdata_dirty.add(group)
            if self.two_port:
                self.results[group] = (self.rng.getrandbits(1), self.rng.getrandbits(1), self.rng.getrandbits(self.index_width))
                self.results_dirty.add(group)
        self.delivered = fresh
        for group in self.rdata_dirty:
            self.rdata_ports[group].value = Immediate(self.rdata[group])
        self.rdata_dirty.clear()
        if self.results_dirty:
            hit = multi_hit = 0
            for group, (group_hit, group_multi_hit, _) in enumerate(self.results):
                hit |= int(group_hit) << group
                multi_hit |= int(group_multi_hit) << group
            self.hit_port.value = Immediate(hit)
            self.multi_hit_port.value = Immediate(multi_hit)
            for group in self.results_dirty:
                self.index_ports[group].value = Immediate(self.results[group][2])
            self.results_dirty.clear()

    def strobes(self, s):
        """Access strobe, read-port strobe and search strobe of a sampled cycle, as group masks."""
        if not self.two_port:
            return s.mem_en, 0, 0
        read = getattr(s, "mem_rd", None)
        search = getattr(s, "mem_search", None)
        return s.mem_en, self.rd_port() if read is None else read, self.search_port() if search is None else search

    def sample(self, s):
        enable, read, search = self.strobes(s)
        # a plane select with no strobe breaks a class rule, so it is checked too
        if enable | read | search or getattr(s, "mem_plane", 0):
            self._access(s)
        if s.rep_shift or s.rep_update:
            self._chain(s)
        if s.in_reset:
            self.on_core_reset()

    def where(self, group, number, cycle):
        kind = self.macro_class(group, number)
        return f"group {group} macro {number} ({CLASS_NAMES.get(kind, kind)}) cycle {cycle}"

    def _access(self, s):
        """Every strobe of a cycle reaches the model of the selected macro by its class."""
        bench = self.bench
        enable, read, search = self.strobes(s)
        strobes = enable | read | search
        test = self.test_port()
        write = self.write_port() & enable
        select = self.select_port()
        address = self.address_port()
        plane = self.plane_port() if self.two_port else 0
        read_address = self.rd_address_port() if read else 0
        if strobes & ~test:
            bench.error(f"memory strobe {strobes & ~test:#06x} with the collars out of test mode")
        if strobes & s.part_rst:
            bench.error(f"memory strobe {strobes & s.part_rst:#06x} to groups whose partition is in reset")
        self.most_groups = max(self.most_groups, strobes.bit_count())
        for group in bits(strobes | plane):
            number = (select >> (4 * group)) & 0xF
            is_enable = enable >> group & 1
            is_write = write >> group & 1
            is_read = read >> group & 1
            is_search = search >> group & 1
            is_plane = plane >> group & 1
            word_address = (address >> (rec.MEM_ADDR_WIDTH * group)) & INDEX_MASK
            port_address = (read_address >> (rec.MEM_ADDR_WIDTH * group)) & INDEX_MASK
            broken = broken_rules(self.group_classes[group][number], is_enable, is_write, is_read, is_search,
                                  is_plane, same_word=word_address == port_address)
            if broken:
                bench.error(f"collar rule broken at {self.where(group, number, s.cycle)}: {', '.join(broken)}")
            if not (strobes >> group) & 1:
                continue
            if self.first_access[group] is None:
                self.first_access[group] = s.cycle
            self.last_access[group] = s.cycle
            if self.geometry[group] is None:
                bench.error(f"access to group {group} without a memory model")
                continue
            key = (group, number)
            self.macro_access[key] = s.cycle
            self.macro_first.setdefault(key, s.cycle)
            self.macro_strobes[key] += is_enable + is_read + is_search
            if broken:
                continue
            macro = self.macro(group, number)
            if is_enable and word_address >= macro.words or is_read and port_address >= macro.words:
                bench.error(f"{self.where(group, number, s.cycle)} address outside the macro")
                continue
            write_access = (word_address, self.wdata_ports[group]()) if is_write else None
            if is_enable and not is_write:
                read_at = word_address
            elif is_read:
                read_at = port_address
            else:
                read_at = None
            key_value = self.wdata_ports[group]() if is_search else None
            try:
                value = macro.access(write=write_access, read=read_at, search=key_value, plane=is_plane)
            except march.CollarError as error:
                bench.error(f"collar rule broken at {self.where(group, number, s.cycle)}: {error}")
                continue
            if is_write:
                self.writes[group] += 1
            if read_at is None and key_value is None:
                continue
            if key_value is None:
                self.reads[group] += 1
            else:
                self.searches[group] += 1
            self._sequence += 1
            due = s.cycle + self.latency[group]
            self.macro_last_result[key] = due
            heapq.heappush(self._pending, (due, self._sequence, group, key_value is not None, value))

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
