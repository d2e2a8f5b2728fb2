import random
from types import SimpleNamespace

import pytest

from env.memory import MemoryBank
from model import march, regfile, tcam
from model import records as rec

GROUPS = rec.NUM_GROUPS
ADDRESS = rec.MEM_ADDR_WIDTH
DATA = rec.MEM_DATA_WIDTH


class Signal:
    """A port of a stand-in design, read through the raw handle as ports.reader reads it."""

    def __init__(self, width):
        self.width = width
        self.level = 0
        self._handle = self

    def __len__(self):
        return self.width

    def get_signal_val_long(self):
        return self.level

    def get_signal_val_binstr(self):
        return format(self.level, f"0{self.width}b")

    @property
    def value(self):
        return self.level

    @value.setter
    def value(self, action):
        self.level = int(getattr(action, "value", action))


class Array(Signal):
    """A packed array of per-group elements."""

    def __init__(self, count, width):
        super().__init__(count * width)
        self.elements = [Signal(width) for _ in range(count)]
        self.element_width = width

    def __getitem__(self, index):
        return self.elements[index]

    @property
    def level(self):
        return sum(element.level << (self.element_width * index) for index, element in enumerate(self.elements))

    @level.setter
    def level(self, value):
        for index, element in enumerate(getattr(self, "elements", ())):
            element.level = (value >> (self.element_width * index)) & ((1 << self.element_width) - 1)


class Design:
    def __init__(self):
        for name in ("o_mem_test", "o_mem_en", "o_mem_we", "o_mem_rd", "o_mem_plane", "o_mem_search", "i_mem_hit",
                     "i_mem_multi_hit", "o_rep_data"):
            setattr(self, name, Signal(GROUPS))
        self.o_mem_sel = Array(GROUPS, 4)
        self.o_mem_addr = Array(GROUPS, ADDRESS)
        self.o_mem_rd_addr = Array(GROUPS, ADDRESS)
        self.i_mem_hit_index = Array(GROUPS, ADDRESS)
        self.o_mem_wdata = Array(GROUPS, DATA)
        self.i_mem_rdata = Array(GROUPS, DATA)


class Bench:
    def __init__(self):
        self.dut = Design()
        self.seed = 3
        self.cycle = 0
        self.errors = []

    def error(self, message):
        self.errors.append(message)


class Driver:
    """Drives one cycle of group strobes into the bank as the testbench core loop does."""

    def __init__(self, latency=1):
        self.bench = Bench()
        self.bank = MemoryBank(self.bench)
        self.latency = latency

    def cycle(self, group=0, macro=0, en=0, we=0, address=0, data=0, rd=0, rd_address=0, plane=0, search=0):
        dut = self.bench.dut
        self.bench.cycle += 1
        self.bank.drive()
        dut.o_mem_test.level = 1 << group
        dut.o_mem_en.level = en << group
        dut.o_mem_we.level = we << group
        dut.o_mem_rd.level = rd << group
        dut.o_mem_plane.level = plane << group
        dut.o_mem_search.level = search << group
        dut.o_mem_sel[group].level = macro
        dut.o_mem_addr[group].level = address
        dut.o_mem_rd_addr[group].level = rd_address
        dut.o_mem_wdata[group].level = data
        sample = SimpleNamespace(cycle=self.bench.cycle, in_reset=False, part_rst=0, mem_en=en << group, rep_shift=0,
                                 rep_update=0, mem_rd=rd << group, mem_search=search << group)
        self.bank.sample(sample)

    def idle(self, cycles=1):
        for _ in range(cycles):
            self.cycle()

    def rdata(self, group=0):
        return self.bench.dut.i_mem_rdata[group].level

    def result(self, group=0):
        dut = self.bench.dut
        return dut.i_mem_hit.level >> group & 1, dut.i_mem_multi_hit.level >> group & 1, dut.i_mem_hit_index[group].level


def configured(latency=1, address_bits=3, faults=None, data_width=DATA, group=0):
    driver = Driver(latency)
    driver.bank.configure(group, address_bits, 1, latency, faults, seed=9, data_width=data_width)
    return driver


@pytest.mark.parametrize("latency", [1, 2, 3])
def test_register_file_read_port_at_the_read_latency(latency):
    driver = configured(latency)
    driver.cycle(macro=12, en=1, we=1, address=5, data=0xABC)
    driver.cycle(macro=12, rd=1, rd_address=5)
    issued = driver.bench.cycle
    seen = {}
    for _ in range(4):
        driver.idle()
        seen[driver.bench.cycle - issued] = driver.rdata()
    assert seen[latency] == 0xABC
    assert all(value != 0xABC for offset, value in seen.items() if offset != latency)
    assert driver.bank.macro_first[(0, 12)] == issued - 1
    assert driver.bank.macro_last_result[(0, 12)] == issued + latency
    assert (driver.bank.reads[0], driver.bank.writes[0]) == (1, 1)
    assert not driver.bench.errors


def test_register_file_write_and_read_in_one_cycle():
    driver = configured()
    driver.cycle(macro=13, en=1, we=1, address=2, data=0x11)
    driver.cycle(macro=13, en=1, we=1, address=3, data=0x22)
    driver.cycle(macro=13, en=1, we=1, address=2, data=0x33, rd=1, rd_address=3)
    driver.cycle(macro=13, en=1, we=1, address=3, data=0x44, rd=1, rd_address=2)
    assert driver.rdata() == 0x22
    driver.idle()
    assert driver.rdata() == 0x33
    assert not driver.bench.errors
    driver.cycle(macro=13, en=1, we=1, address=4, data=0, rd=1, rd_address=4)
    assert any("collar rule" in error for error in driver.bench.errors)


@pytest.mark.parametrize("latency", [1, 3])
def test_tcam_planes_and_search(latency):
    driver = configured(latency, address_bits=2, data_width=8)
    for entry in range(4):
        driver.cycle(macro=14, en=1, we=1, address=entry, data=0xFF if entry < 2 else 0)
        driver.cycle(macro=14, en=1, we=1, address=entry, data=0, plane=1)
    driver.cycle(macro=14, en=1, we=1, address=3, data=0x0F, plane=1)
    driver.cycle(macro=14, search=1, data=0)
    issued = driver.bench.cycle
    driver.cycle(macro=14, en=1, address=3, plane=1)
    for _ in range(latency - 1):
        driver.idle()
    assert driver.bench.cycle == issued + latency
    assert driver.result() == (1, 1, 2)
    driver.idle()
    assert driver.rdata() == 0x0F
    assert driver.bank.searches[0] == 1 and not driver.bench.errors


def test_tcam_faults_reach_the_search():
    driver = configured(2, address_bits=2, data_width=8, faults={15: [tcam.encoder(1, 1), tcam.multi_hit(1)]})
    for entry in range(4):
        driver.cycle(macro=15, en=1, we=1, address=entry, data=0)
        driver.cycle(macro=15, en=1, we=1, address=entry, data=0 if entry else 0xFF, plane=1)
    driver.cycle(macro=15, search=1, data=0x80)
    driver.idle(2)
    # entry 0 matches alone, the encoder reports 2 and the flag reports several
    assert driver.result() == (1, 1, 2)


def test_register_file_faults_reach_the_model():
    driver = configured(faults={12: [regfile.port_interaction(6, 7, 0)]})
    driver.cycle(macro=12, en=1, we=1, address=7, data=0)
    driver.cycle(macro=12, en=1, we=1, address=6, data=1, rd=1, rd_address=7)
    driver.idle()
    assert driver.rdata() == 1


@pytest.mark.parametrize(
    "strobes, message",
    [
        (dict(macro=3, search=1), "search strobe"),
        (dict(macro=12, search=1), "search strobe"),
        (dict(macro=3, rd=1, rd_address=1), "read-port strobe"),
        (dict(macro=14, rd=1, rd_address=1), "read-port strobe"),
        (dict(macro=12, en=1, we=1, plane=1), "plane select"),
        (dict(macro=0, en=1, plane=1), "plane select"),
        (dict(macro=12, en=1, address=1), "read through the access strobe"),
        (dict(macro=14, en=1, search=1), "more than one strobe"),
        (dict(macro=14, search=1, plane=1), "plane select"),
    ],
)
def test_strobes_on_the_wrong_class_fail_the_test(strobes, message):
    driver = configured()
    driver.cycle(**strobes)
    assert any(message in error for error in driver.bench.errors), driver.bench.errors


def test_default_classes_and_models():
    driver = configured()
    assert [driver.bank.macro_class(5, number) for number in range(16)] == [0] * 12 + [1, 1, 2, 2]
    assert isinstance(driver.bank.macro(0, 12), regfile.RegisterFile)
    assert isinstance(driver.bank.macro(0, 14), tcam.Tcam)
    assert type(driver.bank.macro(0, 11)) is march.Macro
    driver.bank.set_classes(rec.pack_macro_classes([(2,) * 16] * 16))
    driver.bank.configure(0, 3, 1, 1)
    assert isinstance(driver.bank.macro(0, 0), tcam.Tcam)


def test_bank_runs_a_group_like_the_model():
    # the model's accesses replayed through the bank give the model's failures
    rng = random.Random(5)
    faults = {12: [regfile.up_coupling(2, 4)], 13: [regfile.port_interaction(3, 4, 0)],
              14: [tcam.match_line(5, False)], 15: [tcam.comparator(1, 3, True)], 11: [march.stuck_at(6, 2, 0)]}
    test = march.MarchTest(first_macro=11, last_macro=15, address_bits=3, column_bits=1, data_width=8,
                           background=rng.randrange(4))
    expected = march.run_march(march.build_macros(test, seed=9, faults=faults), test)
    driver = configured(2, address_bits=3, faults=faults, data_width=8)
    seen = []
    pending = {}
    for number, cycle in march.march_accesses(test):
        strobes = dict(macro=number)
        check = None
        for action, address, data, plane, outcome in cycle:
            if action == march.WRITE:
                strobes.update(en=1, we=1, address=address, data=data, plane=plane)
            elif action == march.READ and number in (12, 13):
                strobes.update(rd=1, rd_address=address)
                check = ("read", address, data)
            elif action == march.READ:
                strobes.update(en=1, address=address, plane=plane)
                check = ("read", address, data)
            else:
                strobes.update(search=1, data=data)
                check = ("search", address, outcome)
        driver.cycle(**strobes)
        if check:
            pending[driver.bench.cycle + 2] = (number, check)
        due = pending.pop(driver.bench.cycle, None)
        if due:
            seen.append(observe(driver, test, *due))
    while pending:
        driver.idle()
        due = pending.pop(driver.bench.cycle, None)
        if due:
            seen.append(observe(driver, test, *due))
    assert not driver.bench.errors
    failures = [item for item in seen if item]
    assert failures == [describe(failure) for failure in expected.failures]
    assert {failure.macro for failure in expected.failures} == {11, 12, 13, 14, 15}


def observe(driver, test, number, check):
    kind, address, value = check
    if kind == "read":
        seen = driver.rdata() & 0xFF
        return ("read", number, address, seen ^ value) if seen != value else None
    result = driver.result()
    if march.search_failed(result, value, address, test.words - 1):
        return ("search", number, address, result)
    return None


def describe(failure):
    if failure.search:
        return ("search", failure.macro, failure.address, (int(failure.hit), int(failure.multi_hit), failure.index))
    return ("read", failure.macro, failure.address, failure.bits)
