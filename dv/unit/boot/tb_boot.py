"""cocotb tests of mbst_boot on its own, with cocotbext-axi's AxiRamRead as the flash."""

import logging
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, Event, First, ReadOnly, RisingEdge
from cocotbext.axi import AxiReadBus
from cocotbext.axi.axi_ram import AxiRamRead

from env.flash import FlashArBus, FlashRBus
from env.ports import reader
from model import image
from model import records as rec
from model.records import (
    BOOT_CAUSE_AXI_ERROR, BOOT_CAUSE_HEADER_CRC, BOOT_CAUSE_HEADER_FIELD, BOOT_CAUSE_OFFLINE_COUNT,
    BOOT_CAUSE_RANGE, BOOT_CAUSE_RECORD_CRC, BOOT_CAUSE_RECORD_TYPE, BOOT_CAUSE_SEED_CRC, BOOT_CAUSE_SEED_FIELD,
    BOOT_CAUSE_SEED_ORDER, BOOT_CAUSE_WATCHDOG, KIND_LBIST, KIND_MBIST, KIND_TRACE, KIND_TRIM,
    RECORD_CAPTURE_TABLE, RECORD_MICROCODE, RECORD_RANGE_MASK, RECORD_SEED_BLOCK, RECORD_SIGNATURES,
    RECORD_TEST, RECORD_TRIM_TABLE, RECORD_XMASK, UNIT_BYTES)

CLOCK_PS = 2500
FLASH_SIZE = 1 << 18
BOOT_CYCLES = 20000
SETTLE_CYCLES = 40
PAGE_BYTES = 4096

WRITE_PORTS = {
    "sched": ("o_sched_write", "o_sched_write_index", "o_sched_write_desc"),
    "sig": ("o_sig_write", "o_sig_write_addr", "o_sig_write_data"),
    "ucode": ("o_ucode_write", "o_ucode_write_addr", "o_ucode_write_data"),
    "xmask": ("o_xmask_write", "o_xmask_write_partition", "o_xmask_write_data"),
    "range": ("o_range_write", "o_range_write_index", "o_range_write_data"),
    "trim": ("o_trim_table_write", None, "o_trim_table_data"),
    "seed": ("o_seed_write", "o_seed_write_addr", "o_seed_write_data"),
}
AR_FIXED = ("o_arid", "o_arsize", "o_arburst", "o_arlock", "o_arcache", "o_arprot")
MONITORED = (
    ("i_rst_n", "i_rvalid", "o_rready", "o_arvalid", "i_arready", "o_araddr", "o_arlen", "o_capture_table",
     "o_boot_status", "o_boot_config_valid", "o_boot_config", "o_fault_events")
    + AR_FIXED
    + tuple(name for ports in WRITE_PORTS.values() for name in ports if name)
)


def build_from_env():
    return rec.Build(
        online_en=os.environ.get("ONLINE_EN", "1") == "1",
        repair_en=os.environ.get("REPAIR_EN", "1") == "1",
        osc_en=os.environ.get("OSC_EN", "1") == "1",
    )


def descriptor_record(kind, **fields):
    return image.record(rec.RECORD_TEST, 0, 0, rec.pack_desc(kind, **fields))


def expected_boot(units, build, axi_error_unit=None, watchdog_unit=None):
    """The model boot of the given 32-byte units, header first, with an AXI error or a watchdog
    expiry at a unit of the same numbering."""
    return image.boot(
        b"".join(units),
        build,
        axi_error_unit=None if axi_error_unit is None else axi_error_unit - 1,
        watchdog_unit=None if watchdog_unit is None else watchdog_unit - 1,
    )


class FlashRam(AxiRamRead):
    """Flash model; a read of an address in error_addresses answers SLVERR."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.error_addresses = set()

    async def _read(self, address, length):
        if address in self.error_addresses:
            raise OSError(f"injected error at {address:#x}")
        return await super()._read(address, length)


class Observation:
    def __init__(self):
        self.writes = []
        self.write_cycles = []
        self.statuses = []
        self.config_pulses = []
        self.fault_pulses = []
        self.bursts = []
        self.beats = 0
        self.errors = []
        self.done_cycle = None
        self.cycle = 0
        self.capture_tables = []

    @property
    def status(self):
        return rec.BOOT_STATUS_PORT_LAYOUT.unpack(self.statuses[-1]) if self.statuses else None


class Env:
    def __init__(self, dut, use_ram=True):
        self.dut = dut
        self.build = build_from_env()
        self.base = int(os.environ.get("FLASH_BASE", "0"))
        self.rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
        self.obs = Observation()
        self.done = Event()
        self.in_reset = True
        dut.i_rst_n.value = Immediate(0)
        dut.i_watchdog_expired.value = Immediate(0)
        cocotb.start_soon(Clock(dut.i_clk, CLOCK_PS, unit="ps").start())
        self.flash = None
        logging.getLogger(f"cocotb.{dut._name}").setLevel(logging.WARNING)
        if use_ram:
            bus = AxiReadBus(FlashArBus(dut, None), FlashRBus(dut, None))
            self.flash = FlashRam(bus, dut.i_clk, dut.i_rst_n, reset_active_level=False, size=FLASH_SIZE)
        cocotb.start_soon(self._monitor())

    # flash contents and reset

    def load(self, units):
        data = b"".join(units)
        self.flash.write(self.base, data + bytes(UNIT_BYTES * 2))
        self.flash.error_addresses = set()

    async def reset(self, cycles=4):
        self.dut.i_rst_n.value = 0
        self.dut.i_watchdog_expired.value = 0
        await ClockCycles(self.dut.i_clk, cycles)
        self.obs = Observation()
        self.done.clear()
        self.dut.i_rst_n.value = 1

    async def wait_done(self, limit=BOOT_CYCLES):
        """Returns SETTLE_CYCLES after the edge that follows done."""
        if self.obs.done_cycle is None:
            await First(self.done.wait(), ClockCycles(self.dut.i_clk, limit))
        await RisingEdge(self.dut.i_clk)
        assert self.obs.done_cycle is not None, f"boot not done after {limit} cycles"
        await ClockCycles(self.dut.i_clk, SETTLE_CYCLES)
        return self.obs

    async def boot(self, units, errors=(), reset_cycles=4):
        self.load(units)
        for address in errors:
            self.flash.error_addresses.add(address)
        await self.reset(reset_cycles)
        return await self.wait_done()

    # cycle monitor

    async def _monitor(self):
        dut = self.dut
        # raw reads, because the monitor looks at every port in every cycle
        port = {name: reader(getattr(dut, name)) for name in MONITORED}
        writes = [(kind, port[strobe], port[address] if address else None, port[data])
                  for kind, (strobe, address, data) in WRITE_PORTS.items()]
        rst_n, rvalid, rready, arvalid, arready = (port[name] for name in
                                                   ("i_rst_n", "i_rvalid", "o_rready", "o_arvalid", "i_arready"))
        previous_ar = None
        cycles_after_reset = 0
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            obs = self.obs
            obs.cycle += 1
            if not rst_n():
                cycles_after_reset = 0
                previous_ar = None
                continue
            cycles_after_reset += 1

            # read channel
            if cycles_after_reset >= 2 and not rready():
                obs.errors.append(f"cycle {obs.cycle}: rready low after reset")
            if rvalid() and rready():
                obs.beats += 1

            # read address channel
            if arvalid():
                address = port["o_araddr"]()
                length = port["o_arlen"]() + 1
                fixed = tuple(port[name]() for name in AR_FIXED)
                if fixed != (0, 3, 1, 0, 0, 0):
                    obs.errors.append(f"cycle {obs.cycle}: ar id/size/burst/lock/cache/prot {fixed}")
                if length > 16:
                    obs.errors.append(f"cycle {obs.cycle}: burst of {length} beats")
                if address % PAGE_BYTES + 8 * length > PAGE_BYTES:
                    obs.errors.append(f"cycle {obs.cycle}: burst at {address:#x} of {length} crosses 4 KB")
                if previous_ar is not None and previous_ar != (address, length):
                    obs.errors.append(f"cycle {obs.cycle}: ar changed before arready")
                if arready():
                    obs.bursts.append((address, length))
                    previous_ar = None
                else:
                    previous_ar = (address, length)
            else:
                if previous_ar is not None:
                    obs.errors.append(f"cycle {obs.cycle}: arvalid dropped before arready")
                previous_ar = None

            # table writes
            strobes = 0
            for kind, strobe, address, data in writes:
                if strobe():
                    strobes += 1
                    obs.writes.append((kind, address() if address else 0, data()))
                    obs.write_cycles.append(obs.cycle)
            if strobes > 1:
                obs.errors.append(f"cycle {obs.cycle}: {strobes} table writes at once")

            # capture table, every change with its cycle
            table = port["o_capture_table"]()
            if not obs.capture_tables or obs.capture_tables[-1][1] != table:
                obs.capture_tables.append((obs.cycle, table))

            # status, configuration and fault
            status = port["o_boot_status"]()
            obs.statuses.append(status)
            if status & 1 and obs.done_cycle is None:
                obs.done_cycle = obs.cycle
                self.done.set()
            if port["o_boot_config_valid"]():
                obs.config_pulses.append((obs.cycle, port["o_boot_config"]()))
            faults = port["o_fault_events"]()
            if faults:
                obs.fault_pulses.append((obs.cycle, faults))


# checks


def first_difference(seen, wanted):
    for index, (a, b) in enumerate(zip(seen, wanted)):
        if a != b:
            return f"write {index}: seen {fmt(a)}, expected {fmt(b)}"
    return f"{len(seen)} writes seen, {len(wanted)} expected"


def fmt(write):
    return f"({write[0]}, {write[1]}, {write[2]:#x})"


def check_sequence(obs, expected):
    """Status, configuration and fault timing around done."""
    assert not obs.errors, "\n".join(obs.errors[:10])
    done = obs.done_cycle
    expected_status = expected.port_status()
    assert obs.status == expected_status, f"status {obs.status}, expected {expected_status}"

    first_done = next(i for i, value in enumerate(obs.statuses) if value & 1)
    assert all(value == 0 for value in obs.statuses[:first_done]), "status changed before done"
    assert len(set(obs.statuses[first_done:])) == 1, "status changed after done"
    assert all(cycle < done for cycle in obs.write_cycles), "table write at or after done"

    if expected.valid:
        assert len(obs.config_pulses) == 1, f"{len(obs.config_pulses)} configuration pulses"
        cycle, value = obs.config_pulses[0]
        assert cycle == done - 1, "configuration pulse not right before done"
        config, dump = rec.unpack_boot_config(value)
        assert config == expected.config, f"configuration {config}, expected {expected.config}"
        assert dump == expected.dump, f"dump configuration {dump}, expected {expected.dump}"
        assert value == expected.boot_config(), "boot_config_t bits"
        assert not obs.fault_pulses, f"fault events on success: {obs.fault_pulses}"
    else:
        assert not obs.config_pulses, "configuration pulsed on a fallback"
        assert obs.fault_pulses == [(done, 1 << rec.FAULT_BOOT_FALLBACK)], \
            f"fault events {obs.fault_pulses}, expected one fallback pulse at {done}"


def check_capture_table(obs, expected):
    """The table leaves reset with its reset value and changes at most once, before done."""
    reset = rec.capture_table_port(rec.CAPTURE_TABLE_RESET)
    wanted = rec.capture_table_port(expected.capture_table)
    values = [value for _, value in obs.capture_tables]
    assert values[0] == reset, f"capture table {values[0]:#x} after reset, expected {reset:#x}"
    assert values[-1] == wanted, f"capture table {values[-1]:#x}, expected {wanted:#x}"
    assert len(values) <= 2, f"capture table changed {len(values) - 1} times"
    assert all(cycle < obs.done_cycle for cycle, _ in obs.capture_tables[1:]), \
        "capture table changed at or after done"


def check_outcome(obs, expected):
    assert obs.writes == expected.writes, first_difference(obs.writes, expected.writes)
    check_sequence(obs, expected)
    check_capture_table(obs, expected)


def check_fetch_plan(obs, base, record_count, block_count=0):
    """Header burst first, then contiguous bursts of records and seed blocks as long as the page
    and image allow."""
    assert obs.bursts[0] == (base, 4), f"header burst {obs.bursts[0]}"
    address = base + UNIT_BYTES
    end = address + UNIT_BYTES * (record_count + block_count)
    for burst_address, length in obs.bursts[1:]:
        assert burst_address == address, f"burst at {burst_address:#x}, expected {address:#x}"
        wanted = min(16, (end - address) // 8, (PAGE_BYTES - address % PAGE_BYTES) // 8)
        assert length == wanted, f"burst at {address:#x} of {length} beats, expected {wanted}"
        address += 8 * length
    assert address == end, "records not all fetched"


def header_for(records, rng=None, **fields):
    values = {}
    if rng is not None:
        values = {
            "budget": rng.randrange(1 << 12),
            "reset_policy": rng.randrange(1 << 32),
            "lock_timeout": rng.randrange(1 << 16),
            "clksel_timeout": rng.randrange(1 << 16),
            "quiesce_debounce": rng.randrange(1 << 16),
            "quiesce_timeout": rng.randrange(1 << 16),
        }
    values.update(fields)
    return image.header(len(records), **values)


async def boot_and_check(env, units, axi_error_unit=None, errors=(), expect_cause=None):
    expected = expected_boot(units, env.build, axi_error_unit)
    if expect_cause is not None:
        assert expected.cause == expect_cause, \
            f"image does not test cause {expect_cause}: model gives {expected.port_status()}"
    obs = await env.boot(units, errors=errors)
    check_outcome(obs, expected)
    return obs, expected


P = rec.CaptureProc

# one legal instruction of each element type, junk in the slots past the last operation
SAMPLE_PROGRAM = (
    rec.pack_instr([(rec.ACTION_WRITE, 1), (rec.ACTION_READ, 1), (rec.ACTION_WRITE, 0)], down=True,
                   unused=[0x1F] * 5),
    rec.pack_instr([(rec.ACTION_READ, 0), (rec.ACTION_WRITE, 1)], element=rec.ELEMENT_TWO_PORT,
                   unused=[0x17] * 6),
    rec.pack_instr([(rec.ACTION_WRITE, 1, rec.PLANE_MASK), (rec.ACTION_SEARCH, 0, rec.OUTCOME_HIT_MULTI_BELOW),
                    (rec.ACTION_READ, 0, rec.PLANE_DATA)], element=rec.ELEMENT_TCAM, solid=True,
                   unused=[0x03] * 5),
    rec.pack_instr([(rec.ACTION_SEARCH, 1, rec.OUTCOME_MISS)] * 8, element=rec.ELEMENT_BIT_WALK, down=True,
                   end=True),
)
SAMPLE_CAPTURE_TABLE = (P(0b0001), P(0b0011), P(0b0101), P(0b1111, True), P(0b0001, True), P(0b0010),
                        P(0b1001), P(0b1000, True))


def full_microcode_record(rng):
    """A legal microcode record of four instructions of random element types."""
    count = image.MICROCODE_PER_RECORD
    return image.microcode_record(rng.randrange(rec.UCODE_DEPTH - count + 1),
                                  [image.random_instruction(rng) for _ in range(count)])


def sample_records(build):
    """One legal record of every type the build takes, at limits where possible."""
    records = [
        descriptor_record(KIND_LBIST, target=15, offline=1, weight=7, watchdog=1, seed=1 << 63,
                          patterns=1 << 20, chain_length=512, interval_log=20, sig_base=255,
                          at_speed=1, capture_first=4, capture_count=3),
        descriptor_record(KIND_LBIST, target=0, offline=1, weight=1, watchdog=0xFFFF, seed=5,
                          patterns=1000, chain_length=8, interval_log=6, sig_base=240,
                          capture_first=0, capture_count=2),
        descriptor_record(KIND_LBIST, target=3, offline=1, weight=2, watchdog=3, seed=9, patterns=1,
                          chain_length=1, interval_log=3, sig_base=0),
        descriptor_record(KIND_MBIST, target=7, offline=1, retry=1, weight=3, watchdog=10, program_start=31,
                          builtin=0, first_macro=2, last_macro=2, address_bits=12, column_bits=12,
                          fast_row=1, background=3, data_width=144, read_latency=3),
        image.record(RECORD_SIGNATURES, 253, 3, (1 << 192) - 12345),
        image.microcode_record(rec.UCODE_DEPTH - len(SAMPLE_PROGRAM), SAMPLE_PROGRAM),
        image.record(RECORD_XMASK, 15, 0, (1 << 191) | (1 << 127) | 0xDEAD),
        image.record(RECORD_RANGE_MASK, 13, 3,
                     rec.pack_range(4, 4, 127, 15)
                     | rec.pack_range(9, 3, 0, 0, valid=0) << 64
                     | rec.pack_range(0, (1 << 24) - 1, 5, 6) << 128),
    ]
    if build.online_en:
        records.append(descriptor_record(KIND_MBIST, target=1, online=1, weight=0, watchdog=2,
                                         builtin=1, address_bits=1, column_bits=0, data_width=1,
                                         read_latency=1, repair_enable=int(build.repair_en)))
    if build.osc_en:
        records += [
            descriptor_record(KIND_TRIM, offline=1, weight=1, watchdog=4, target_count=1, window=256,
                              reciprocal=0x1234, tolerance=7),
            descriptor_record(KIND_TRACE, offline=1, weight=1, watchdog=4, window=65536, samples=3,
                              osc_low=3, osc_high=3, pll_low=0, pll_high=0xFFFFF),
            image.record(RECORD_TRIM_TABLE, 0, 0, (1 << 128) - 3),
        ]
    # the capture table goes ahead of every test
    records.insert(0, image.capture_table_record(SAMPLE_CAPTURE_TABLE, index=0xFF, count=0xFF,
                                                 reserved=(1 << 192) - 1))
    return records


# tests


@cocotb.test()
async def test_good_image(dut):
    """Every record type of the build, written once each, then done with the header values."""
    env = Env(dut)
    records = sample_records(env.build)
    units = [header_for(records, env.rng)] + records
    obs, expected = await boot_and_check(env, units)
    assert expected.valid
    check_fetch_plan(obs, env.base, len(records))

    records = image.random_records(env.rng, env.build, 128)
    units = [header_for(records, env.rng)] + records
    obs, expected = await boot_and_check(env, units)
    assert expected.valid and len(obs.writes) > 128
    check_fetch_plan(obs, env.base, 128)

    # records of four writes, the most a record has, back to back
    records = [full_microcode_record(env.rng) for _ in range(100)]
    units = [header_for(records, env.rng)] + records
    obs, expected = await boot_and_check(env, units)
    assert len(obs.writes) == 400
    check_fetch_plan(obs, env.base, len(records))

    units = [header_for([], env.rng)]
    obs, expected = await boot_and_check(env, units)
    assert expected.valid and not expected.schedule
    assert obs.writes == [] and len(obs.bursts) == 1


@cocotb.test()
async def test_flash_backpressure(dut):
    """Random gaps on arready and rvalid change no write."""
    env = Env(dut)

    def gaps(probability):
        while True:
            yield env.rng.random() < probability

    env.flash.ar_channel.set_pause_generator(gaps(0.6))
    env.flash.r_channel.set_pause_generator(gaps(0.4))
    # a capture table record must come ahead of every test, so the sample goes in without it
    records = image.random_records(env.rng, env.build, 100, capture_table=False)
    records[10:10] = [unit for unit in sample_records(env.build)
                      if image.record_fields(unit)["type"] != RECORD_CAPTURE_TABLE]
    records = records[:128]
    units = [header_for(records, env.rng)] + records
    obs, expected = await boot_and_check(env, units)
    assert expected.valid
    check_fetch_plan(obs, env.base, len(records))


@cocotb.test()
async def test_header_crc(dut):
    """A header with a bad CRC falls back, and its bypass flag is ignored."""
    env = Env(dut)
    records = sample_records(env.build)
    head = header_for(records, env.rng, bypass=1)
    for bit in (40, 48, 200, 224, 255):
        units = [image.flip_bit(head, bit)] + records
        obs, _ = await boot_and_check(env, units, expect_cause=BOOT_CAUSE_HEADER_CRC)
        assert obs.status["bypass"] == 0
        assert len(obs.bursts) == 1, "records fetched after a bad header"


@cocotb.test()
async def test_header_fields(dut):
    """Wrong magic or more than 128 records fall back with the field cause."""
    env = Env(dut)
    records = sample_records(env.build)
    await boot_and_check(env, [header_for(records, magic=0x4D425355)] + records,
                         expect_cause=BOOT_CAUSE_HEADER_FIELD)
    many = image.random_records(env.rng, env.build, 129)
    await boot_and_check(env, [header_for(many)] + many, expect_cause=BOOT_CAUSE_HEADER_FIELD)
    await boot_and_check(env, [image.header(255)] + many, expect_cause=BOOT_CAUSE_HEADER_FIELD)


@cocotb.test()
async def test_record_crc(dut):
    """A flipped bit in any record field falls back after the records ahead of it are written."""
    env = Env(dut)
    for position, bit in ((0, 0), (6, 100), (11, 230), (3, 27)):
        records = image.random_records(env.rng, env.build, 12)
        records[position] = image.flip_bit(records[position], bit)
        obs, _ = await boot_and_check(env, [header_for(records)] + records, expect_cause=BOOT_CAUSE_RECORD_CRC)
        assert obs.status["failed_record"] == position


@cocotb.test()
async def test_record_type(dut):
    """Record types other than 1 to 6, 8 and 9 fall back."""
    env = Env(dut)
    for position, kind in ((0, 0x00), (5, 0x07), (7, 0x0A), (9, 0xFF)):
        records = image.random_records(env.rng, env.build, 10)
        records[position] = image.with_record_fields(records[position], type=kind)
        obs, _ = await boot_and_check(env, [header_for(records)] + records, expect_cause=BOOT_CAUSE_RECORD_TYPE)
        assert obs.status["failed_record"] == position


async def range_case(env, bad, position=4, total=9, passes=False):
    # the records around the case keep the reset capture table, which every LBIST case fits
    records = image.random_records(env.rng, env.build, total, capture_table=False)
    records[position] = bad
    units = [header_for(records)] + records
    obs, expected = await boot_and_check(env, units, expect_cause=None if passes else BOOT_CAUSE_RANGE)
    if passes:
        assert expected.valid
    else:
        assert obs.status["failed_record"] == position
    return obs


@cocotb.test()
async def test_range_classes(dut):
    """Each named range rule, with its passing boundary next to it."""
    env = Env(dut)
    lbist = dict(target=2, offline=1, weight=1, watchdog=1, seed=1, chain_length=8)

    # partition beyond the build
    await range_case(env, image.record(RECORD_XMASK, 16, 0, 1))
    await range_case(env, image.record(RECORD_XMASK, 15, 0, 1), passes=True)

    # pattern count
    await range_case(env, descriptor_record(KIND_LBIST, patterns=0, interval_log=0, sig_base=0, **lbist))
    await range_case(env, descriptor_record(KIND_LBIST, patterns=1, interval_log=0, sig_base=0, **lbist),
                     passes=True)

    # signatures past the RAM, the DR-3 case and its boundary
    await range_case(env, descriptor_record(KIND_LBIST, patterns=1000, interval_log=6, sig_base=250, **lbist))
    await range_case(env, descriptor_record(KIND_LBIST, patterns=1000, interval_log=6, sig_base=240, **lbist),
                     passes=True)
    await range_case(env, descriptor_record(KIND_LBIST, patterns=1025, interval_log=2, sig_base=0, **lbist))
    await range_case(env, descriptor_record(KIND_LBIST, patterns=1024, interval_log=2, sig_base=0, **lbist),
                     passes=True)

    # interval below 8 shifts
    short = dict(lbist, chain_length=1)
    await range_case(env, descriptor_record(KIND_LBIST, patterns=64, interval_log=2, sig_base=0, **short))
    await range_case(env, descriptor_record(KIND_LBIST, patterns=64, interval_log=3, sig_base=0, **short),
                     passes=True)
    short = dict(lbist, chain_length=7)
    await range_case(env, descriptor_record(KIND_LBIST, patterns=64, interval_log=0, sig_base=0, **short))

    # kinds and options absent from a reduced build
    trim = descriptor_record(KIND_TRIM, offline=1, weight=1, watchdog=1, target_count=5, window=1024)
    trace = descriptor_record(KIND_TRACE, offline=1, weight=1, watchdog=1, window=1024, samples=3,
                              osc_high=1, pll_high=1)
    table = image.record(RECORD_TRIM_TABLE, 0, 0, 77)
    online = descriptor_record(KIND_MBIST, target=1, online=1, weight=1, watchdog=1, builtin=1,
                               address_bits=4, data_width=8, read_latency=1)
    repair = descriptor_record(KIND_MBIST, target=1, offline=1, weight=1, watchdog=1, builtin=1,
                               address_bits=4, data_width=8, read_latency=1, repair_enable=1)
    for bad, built in ((trim, env.build.osc_en), (trace, env.build.osc_en), (table, env.build.osc_en),
                       (online, env.build.online_en), (repair, env.build.repair_en)):
        await range_case(env, bad, passes=built)

    # every other rule, one at a time
    for kind, faults in image.descriptor_faults(env.build).items():
        if kind in (KIND_TRIM, KIND_TRACE) and not env.build.osc_en:
            continue
        for change in faults:
            good = image.random_test(env.rng, env.build)
            while rec.COMMON_LAYOUT.get(image.record_fields(good)["payload"], "kind") != kind:
                good = image.random_test(env.rng, env.build)
            await range_case(env, image.with_test_fields(good, **change))
    for kind, change in image.table_faults(env.build):
        good = image.random_data(env.rng, env.build)
        while image.record_fields(good)["type"] != kind:
            good = image.random_data(env.rng, env.build)
        await range_case(env, image.with_record_fields(good, **change))

    # a bad range-mask entry counts only when it is written
    entries = rec.pack_range(0, 0, 0, 0) | rec.pack_range(8, 7, 1, 1) << 64
    await range_case(env, image.record(RECORD_RANGE_MASK, 0, 2, entries))
    await range_case(env, image.record(RECORD_RANGE_MASK, 0, 1, entries), passes=True)


@cocotb.test()
async def test_instruction_rules(dut):
    """Every instruction rule broken alone, in every slot of a microcode record, fails the boot
    with a field out of range at that record. Four good instructions, slots past the count and
    index plus count at 32 pass, and 33 fails."""
    env = Env(dut)
    count = image.MICROCODE_PER_RECORD
    faults = image.instruction_faults()
    assert all(rec.instr_rule_broken(word) for word in faults)
    for number, fault in enumerate(faults):
        slot = number % count
        words = [image.random_instruction(env.rng) for _ in range(count)]
        words[slot] = fault
        await range_case(env, image.microcode_record(env.rng.randrange(rec.UCODE_DEPTH - count + 1), words),
                         position=1 + number % 7)
        await range_case(env, image.microcode_record(3, [fault]), position=number % 9)

    # a broken instruction past the count is not checked
    words = [image.random_instruction(env.rng) for _ in range(count)]
    words[count - 1] = faults[0]
    await range_case(env, image.microcode_record(0, words, count=count - 1), passes=True)

    # every element type in one record, at the top of the store and one past it
    obs = await range_case(env, image.microcode_record(rec.UCODE_DEPTH - count, SAMPLE_PROGRAM), passes=True)
    stored = [(address, data) for kind, address, data in obs.writes if kind == "ucode"]
    assert (rec.UCODE_DEPTH - count, SAMPLE_PROGRAM[0]) in stored
    assert (rec.UCODE_DEPTH - 1, SAMPLE_PROGRAM[-1]) in stored
    await range_case(env, image.microcode_record(rec.UCODE_DEPTH - count + 1, SAMPLE_PROGRAM))
    await range_case(env, image.microcode_record(rec.UCODE_DEPTH - 1, SAMPLE_PROGRAM[:1]), passes=True)
    await range_case(env, image.microcode_record(rec.UCODE_DEPTH - 1, SAMPLE_PROGRAM[:2]))
    await range_case(env, image.microcode_record(0, SAMPLE_PROGRAM, count=count + 1))


def lbist_record(first, count, at_speed=0, target=2, extra=0):
    """An LBIST test record using capture entries first to first + count; extra is ORed into the
    payload."""
    payload = rec.pack_desc(KIND_LBIST, target=target, offline=1, weight=1, watchdog=1, seed=3, patterns=10,
                            chain_length=8, interval_log=0, sig_base=0, at_speed=at_speed,
                            capture_first=first, capture_count=count)
    return image.record(RECORD_TEST, 0, 0, payload | extra)


async def capture_case(env, records, failing=None):
    """Boots the records after a header; failing is the index of the record that must fail its
    range check, None for a good image."""
    units = [header_for(records)] + records
    obs, expected = await boot_and_check(env, units,
                                         expect_cause=None if failing is None else BOOT_CAUSE_RANGE)
    if failing is None:
        assert expected.valid, f"image expected to pass fails with {expected.port_status()}"
    else:
        assert obs.status["failed_record"] == failing
    return obs, expected


@cocotb.test()
async def test_capture_table(dut):
    """The capture table record, the range rules it brings and the table it leaves."""
    env = Env(dut)
    table = SAMPLE_CAPTURE_TABLE
    loaded = image.capture_table_record(table)
    mbist = descriptor_record(KIND_MBIST, target=1, offline=1, weight=1, watchdog=1, builtin=1,
                              address_bits=4, data_width=8, read_latency=1)
    data = image.record(RECORD_XMASK, 3, 0, 0x55)

    # without the record the reset table holds, and any window that fits passes without at speed
    _, expected = await capture_case(env, [data, lbist_record(0, 3), lbist_record(4, 3), lbist_record(7, 0)])
    assert expected.capture_table == rec.CAPTURE_TABLE_RESET
    assert expected.capture_registers() == {rec.REG_CAPTURE_TABLE0: 0x01010301, rec.REG_CAPTURE_TABLE1: 0x01010101}

    # a loaded table: windows of launch-on-capture entries need no at speed, launch-on-shift ones do
    good = [data, loaded, mbist, lbist_record(0, 2), lbist_record(5, 1), lbist_record(4, 3, at_speed=1),
            lbist_record(2, 1, at_speed=1), lbist_record(6, 0), lbist_record(7, 0, at_speed=1)]
    _, expected = await capture_case(env, good)
    assert expected.capture_table == table

    # reserved bits, index and count of the record, and LBIST bit 175, are not checked
    spare = image.capture_table_record(table, index=0x5A, count=0xA5, reserved=(1 << 192) - 1)
    await capture_case(env, [spare, lbist_record(0, 0, extra=1 << 175)])

    # the capture fields of other kinds are not capture entries
    await capture_case(env, [loaded, image.record(RECORD_TEST, 0, 0, image.record_fields(mbist)["payload"]
                                                  | (0x1F << 177))])

    # every entry needs a pulse
    for entry in range(rec.CAPTURE_ENTRIES):
        payload = image.capture_table_faults(rec.pack_capture_table(table))[entry]
        obs, _ = await capture_case(env, [data, image.record(RECORD_CAPTURE_TABLE, 0, 1, payload), mbist],
                                    failing=1)

    # at most one record, and none after a test record
    await capture_case(env, [loaded, data, image.capture_table_record(table)], failing=2)
    await capture_case(env, [loaded, image.capture_table_record(rec.CAPTURE_TABLE_RESET)], failing=1)
    await capture_case(env, [data, mbist, loaded], failing=2)
    await capture_case(env, [lbist_record(0, 0), loaded], failing=1)

    # first plus n at most 8
    for first, count in ((7, 1), (5, 3), (6, 2), (7, 3)):
        await capture_case(env, [loaded, lbist_record(first, count, at_speed=1)], failing=1)
        await capture_case(env, [lbist_record(first, count)], failing=0)

    # a launch-on-shift entry anywhere in the window needs at speed, also under a failing later record
    for first, count in ((3, 0), (2, 1), (1, 2), (0, 3), (4, 0), (7, 0), (5, 2)):
        obs, expected = await capture_case(env, [loaded, data, lbist_record(first, count)], failing=2)
        assert expected.capture_table == table

    # random tables, each window checked against the model
    for _ in range(6):
        table = image.random_capture_table(env.rng, los=0.4)
        records = [image.capture_table_record(table, env.rng.randrange(256), env.rng.randrange(256),
                                              env.rng.getrandbits(192))]
        for _ in range(8):
            count = env.rng.randrange(4)
            records.append(lbist_record(env.rng.randrange(8), count, at_speed=env.rng.randrange(2)))
        units = [header_for(records)] + records
        await boot_and_check(env, units)


@cocotb.test()
async def test_short_reset(dut):
    """A reset of one cycle, after a boot that loaded the capture table and while one is loading
    it, brings the reset table back, and the next boot runs as after a long reset."""
    env = Env(dut)
    records = image.random_records(env.rng, env.build, 40, capture_table=True)
    units = [header_for(records, env.rng)] + records
    expected = expected_boot(units, env.build)
    assert expected.valid and expected.capture_table != rec.CAPTURE_TABLE_RESET
    bare = [header_for([], env.rng)]
    bare_expected = expected_boot(bare, env.build)

    # after done, into the same image and into one without the record
    obs = await env.boot(units)
    check_outcome(obs, expected)
    obs = await env.boot(units, reset_cycles=1)
    check_outcome(obs, expected)
    obs = await env.boot(bare, reset_cycles=1)
    check_outcome(obs, bare_expected)

    # right after the table changed, with the fetch still running
    env.load(units)
    await env.reset()
    for _ in range(BOOT_CYCLES):
        if len(env.obs.capture_tables) > 1:
            break
        await RisingEdge(dut.i_clk)
    assert env.obs.done_cycle is None and len(env.obs.capture_tables) == 2, "capture table not loaded mid-boot"
    await env.reset(1)
    obs = await env.wait_done()
    check_outcome(obs, expected)


@cocotb.test()
async def test_offline_count(dut):
    """64 off-line tests pass, the 65th falls back at its own record."""
    env = Env(dut)
    mbist = dict(builtin=1, address_bits=4, data_width=8, read_latency=1, weight=1, watchdog=1)

    def offline_test(number):
        return descriptor_record(KIND_MBIST, target=number % 16, offline=1, **mbist)

    records = [image.record(RECORD_XMASK, 0, 0, 1)] + [offline_test(n) for n in range(65)]
    obs, _ = await boot_and_check(env, [header_for(records)] + records, expect_cause=BOOT_CAUSE_OFFLINE_COUNT)
    assert obs.status["failed_record"] == 65

    records = [offline_test(n) for n in range(64)] + [image.record(RECORD_XMASK, 1, 0, 2)]
    if env.build.online_en:
        records += [descriptor_record(KIND_MBIST, target=n % 16, online=1, **mbist) for n in range(30)]
    obs, expected = await boot_and_check(env, [header_for(records)] + records)
    assert expected.valid
    assert obs.status["entries"] == 64 + (30 if env.build.online_en else 0)


@cocotb.test()
async def test_axi_slverr(dut):
    """SLVERR on any beat falls back, after the records completed before that beat."""
    env = Env(dut)
    records = image.random_records(env.rng, env.build, 20)
    units = [header_for(records)] + records
    for beat in (0, 3, 4 + 5 * 4 + 1, 4 + 19 * 4 + 3, 4 + 7 * 4):
        unit = beat // 4
        obs, _ = await boot_and_check(env, units, axi_error_unit=unit, errors=[env.base + 8 * beat],
                                      expect_cause=BOOT_CAUSE_AXI_ERROR)
        assert obs.status["failed_record"] == 0

    # a failing record ahead of the error keeps its own cause
    broken = list(records)
    broken[4] = image.with_record_fields(broken[4], type=0x0A)
    units = [header_for(broken)] + broken
    await boot_and_check(env, units, axi_error_unit=6, errors=[env.base + 8 * (6 * 4 + 2)],
                         expect_cause=BOOT_CAUSE_RECORD_TYPE)


async def responder(env, units, bad):
    """Minimal AXI read slave with a chosen RLAST or RID fault on one beat."""
    dut = env.dut
    data = b"".join(units)
    beats = deque()
    dut.i_arready.value = 1
    dut.i_rvalid.value = 0
    dut.i_rlast.value = 0
    dut.i_rresp.value = 0
    dut.i_rid.value = 0
    dut.i_rdata.value = 0
    while True:
        await RisingEdge(dut.i_clk)
        if dut.o_arvalid.value and dut.i_arready.value:
            address = int(dut.o_araddr.value)
            length = int(dut.o_arlen.value) + 1
            for n in range(length):
                beats.append((address + 8 * n, n == length - 1))
        if beats and not (dut.i_rvalid.value and not dut.o_rready.value):
            address, last = beats.popleft()
            offset = address - env.base
            word = int.from_bytes(data[offset:offset + 8], "little") if offset + 8 <= len(data) else 0
            kind = bad.get(offset // 8)
            dut.i_rvalid.value = 1
            dut.i_rdata.value = word
            dut.i_rlast.value = int(not last) if kind == "rlast" else int(last)
            dut.i_rid.value = 5 if kind == "rid" else 0
        elif not beats:
            dut.i_rvalid.value = 0


@cocotb.test()
async def test_rlast_and_rid(dut):
    """A missing or early RLAST, or a foreign RID, is an AXI error."""
    env = Env(dut, use_ram=False)
    records = image.random_records(env.rng, env.build, 24)
    units = [header_for(records)] + records
    ends = {(address - env.base) // 8 + length - 1 for address, length in planned_bursts(env.base, len(records))}
    # the last beat of a burst loses its RLAST, any other beat gains one
    cases = [2, 3, 6, min(ends - {3}), max(ends), max(ends) - 1]
    assert {beat in ends for beat in cases} == {True, False}
    for beat in cases:
        for kind in ("rlast", "rid"):
            expected = expected_boot(units, env.build, axi_error_unit=beat // 4)
            assert expected.cause == BOOT_CAUSE_AXI_ERROR
            await env.reset()
            task = cocotb.start_soon(responder(env, units, {beat: kind}))
            obs = await env.wait_done()
            task.cancel()
            check_outcome(obs, expected)


def planned_bursts(base, count):
    bursts = [(base, 4)]
    address = base + UNIT_BYTES
    end = address + UNIT_BYTES * count
    while address < end:
        length = min(16, (end - address) // 8, (PAGE_BYTES - address % PAGE_BYTES) // 8)
        bursts.append((address, length))
        address += 8 * length
    return bursts


async def count_beats_then_pause(env, limit):
    while env.obs.beats < limit:
        await RisingEdge(env.dut.i_clk)
    env.flash.r_channel.pause = True


@cocotb.test()
async def test_watchdog_stall(dut):
    """A stalled flash and the watchdog: fallback, then late beats are dropped."""
    env = Env(dut)
    records = image.random_records(env.rng, env.build, 40)
    units = [header_for(records, env.rng)] + records
    good = expected_boot(units, env.build)
    assert good.valid

    for stop_beats, channel in ((0, "r"), (0, "ar"), (4 + 4 * 9 + 2, "r"), (4 + 4 * 23, "r")):
        env.load(units)
        if channel == "r":
            env.flash.r_channel.pause = stop_beats == 0
        else:
            env.flash.ar_channel.pause = True
        await env.reset()
        if channel == "r" and stop_beats:
            pauser = cocotb.start_soon(count_beats_then_pause(env, stop_beats))
        await ClockCycles(dut.i_clk, 400)
        assert env.obs.done_cycle is None, "boot finished on a stalled flash"
        beats = env.obs.beats
        dut.i_watchdog_expired.value = 1
        obs = await env.wait_done()

        # the records whose four beats all arrived are written before the fallback
        expected = expected_boot(units, env.build, watchdog_unit=beats // 4)
        assert expected.cause == BOOT_CAUSE_WATCHDOG
        check_outcome(obs, expected)

        # release the flash: the rest of the burst comes late and is dropped
        writes = list(obs.writes)
        env.flash.r_channel.pause = False
        env.flash.ar_channel.pause = False
        await ClockCycles(dut.i_clk, 300)
        assert obs.writes == writes, "late beats were written"
        assert obs.beats > beats, "late beats never arrived"
        check_sequence(obs, expected)
        dut.i_watchdog_expired.value = 0
        if channel == "r" and stop_beats:
            pauser.cancel()

    # an expiry while the last record is being written
    slow = [full_microcode_record(env.rng) for _ in range(12)]
    slow_units = [header_for(slow, env.rng)] + slow
    slow_good = expected_boot(slow_units, env.build)
    env.load(slow_units)
    await env.reset()
    for _ in range(BOOT_CYCLES):
        if len(env.obs.writes) > len(slow_good.writes) - image.MICROCODE_PER_RECORD:
            break
        await RisingEdge(dut.i_clk)
    assert env.obs.done_cycle is None and len(env.obs.writes) < len(slow_good.writes)
    dut.i_watchdog_expired.value = 1
    obs = await env.wait_done()
    expected = expected_boot(slow_units, env.build, watchdog_unit=len(slow_units))
    assert expected.writes[: len(slow_good.writes)] == slow_good.writes
    check_outcome(obs, expected)
    dut.i_watchdog_expired.value = 0

    # an expiry after a good boot changes nothing
    obs = await env.boot(units)
    dut.i_watchdog_expired.value = 1
    await ClockCycles(dut.i_clk, 50)
    check_outcome(obs, good)


@cocotb.test()
async def test_bypass(dut):
    """Bypass only from a good header, and records are still fetched and checked."""
    env = Env(dut)
    records = sample_records(env.build)
    head = header_for(records, env.rng, bypass=1)
    obs, expected = await boot_and_check(env, [head] + records)
    assert obs.status["bypass"] == 1 and obs.status["valid"] == 1
    check_fetch_plan(obs, env.base, len(records))

    obs, _ = await boot_and_check(env, [image.flip_bit(head, 60)] + records, expect_cause=BOOT_CAUSE_HEADER_CRC)
    assert obs.status["bypass"] == 0

    broken = list(records)
    broken[2] = image.flip_bit(broken[2], 77)
    obs, _ = await boot_and_check(env, [head] + broken, expect_cause=BOOT_CAUSE_RECORD_CRC)
    assert obs.status["bypass"] == 0 and obs.status["failed_record"] == 2


@cocotb.test()
async def test_random_images(dut):
    """Random legal images, half of them with one fault, against the model."""
    env = Env(dut)
    causes = set()
    for _ in range(40):
        count = env.rng.choice([0, 1, 2, 5, 17, 40, 64, 100, 128])
        records = image.random_records(env.rng, env.build, count)
        errors = []
        axi_unit = None
        if count and env.rng.random() < 0.5:
            position = env.rng.randrange(count)
            table = image.image_capture_table(records[:position])
            records[position] = image.break_record(env.rng, env.build, records[position], table)
        elif count and env.rng.random() < 0.2:
            beat = env.rng.randrange(4 * (count + 1))
            axi_unit = beat // 4
            errors = [env.base + 8 * beat]
        units = [header_for(records, env.rng, bypass=env.rng.randrange(2))] + records
        if env.rng.random() < 0.1:
            units[0] = image.flip_bit(units[0], env.rng.randrange(256))
        obs, expected = await boot_and_check(env, units, axi_error_unit=axi_unit, errors=errors)
        causes.add(expected.cause)
    assert len(causes) >= 4, f"random images reached only causes {sorted(causes)}"


# seed blocks


def seed_units(records, seeds, rng=None, blocks=None, **fields):
    """Header, records and the seed blocks of a seed table; blocks replaces the blocks built from
    the seeds, and the header seed count is len(seeds) unless given."""
    fields.setdefault("seed_count", len(seeds))
    if blocks is None:
        blocks = image.seed_blocks(seeds)
    return [header_for(records, rng, **fields)] + list(records) + list(blocks)


def seeded_lbist(seed_base=0, seed_count=0, seed_period_log=0, **fields):
    values = dict(target=2, offline=1, weight=1, watchdog=1, seed=1, patterns=64, chain_length=8,
                  interval_log=4, sig_base=0)
    values.update(fields)
    return descriptor_record(KIND_LBIST, seed_base=seed_base, seed_count=seed_count,
                             seed_period_log=seed_period_log, **values)


def seed_writes(obs):
    return [(address, data) for kind, address, data in obs.writes if kind == "seed"]


def check_seed_ram(obs, seeds):
    """Seed s of the table at address s, each written once, and all after the record writes."""
    written = seed_writes(obs)
    assert written == list(enumerate(seeds)), \
        f"{len(written)} seed writes, first difference at " \
        f"{next((i for i, (a, b) in enumerate(zip(written, enumerate(seeds))) if a != b), len(written))}"
    kinds = [kind for kind, _, _ in obs.writes]
    if written and "seed" in kinds:
        first = kinds.index("seed")
        assert all(kind == "seed" for kind in kinds[first:first + len(seeds)]), "seed writes interleaved"


def block_with(seeds, position, **fields):
    """Seed block at a position of a table with some record fields replaced, resealed."""
    return image.with_record_fields(image.seed_blocks(seeds)[position], **fields)


@cocotb.test()
async def test_seed_images(dut):
    """Images with 1, 3, 4 and 512 seeds: each seed written once at its address after the records."""
    env = Env(dut)
    for total in (1, 3, 4, 512):
        seeds = image.random_seeds(env.rng, total)
        records = image.random_records(env.rng, env.build, 12, capture_table=False, seed_count=total)
        records += [seeded_lbist(0, total, 0, patterns=8, interval_log=5),
                    seeded_lbist(total - 1, 1, 8, target=9)]
        units = seed_units(records, seeds, env.rng)
        obs, expected = await boot_and_check(env, units)
        assert expected.valid and expected.seeds == seeds
        check_seed_ram(obs, seeds)
        check_fetch_plan(obs, env.base, len(records), len(image.seed_blocks(seeds)))

    # a seed table without records
    seeds = image.random_seeds(env.rng, 5)
    obs, expected = await boot_and_check(env, seed_units([], seeds, env.rng, bypass=1))
    assert expected.valid and obs.status["bypass"] == 1 and obs.status["entries"] == 0
    check_seed_ram(obs, seeds)
    check_fetch_plan(obs, env.base, 0, 2)

    # the longest image: 128 records and 171 seed blocks, across a 4 KB boundary in the default build
    seeds = image.random_seeds(env.rng, rec.SEED_DEPTH)
    records = image.random_records(env.rng, env.build, rec.MAX_ENTRIES, seed_count=rec.SEED_DEPTH)
    units = seed_units(records, seeds, env.rng)
    assert len(units) == 300
    obs, expected = await boot_and_check(env, units)
    assert expected.valid
    check_seed_ram(obs, seeds)
    check_fetch_plan(obs, env.base, rec.MAX_ENTRIES, rec.SEED_BLOCKS)

    # slots past the count of the last block are not checked
    seeds = image.random_seeds(env.rng, 4)
    last = image.seed_block_record(1, [seeds[3], 0, 0xFFFF], count=1)
    obs, expected = await boot_and_check(env, seed_units([], seeds, blocks=image.seed_blocks(seeds)[:1] + [last]))
    assert expected.valid
    check_seed_ram(obs, seeds)

    # blocks past the header seed count are not read
    seeds = image.random_seeds(env.rng, 9)
    obs, expected = await boot_and_check(env, seed_units([], seeds, seed_count=6))
    assert expected.valid and len(obs.bursts) == 2
    check_seed_ram(obs, seeds[:6])


async def seed_case(env, units, cause, index, written):
    obs, _ = await boot_and_check(env, units, expect_cause=cause)
    assert obs.status["failed_record"] == index, f"failed index {obs.status['failed_record']}, expected {index}"
    assert seed_writes(obs) == list(enumerate(written)), "seeds of failed or unread blocks written"
    return obs


@cocotb.test()
async def test_seed_block_errors(dut):
    """Every seed block error with its cause and block index, and nothing of the block written."""
    env = Env(dut)
    seeds = image.random_seeds(env.rng, rec.SEED_DEPTH)
    records = image.random_records(env.rng, env.build, 5, seed_count=rec.SEED_DEPTH)
    good = image.seed_blocks(seeds)
    last = len(good) - 1

    def units_with(index, block):
        blocks = list(good)
        blocks[index] = block
        return seed_units(records, seeds, blocks=blocks)

    for index in (0, 1, 100, 150, last):
        before = seeds[:3 * index]
        count = min(3, len(seeds) - 3 * index)

        # crc
        for bit in (0, 8 * index % 224 + 11, 229):
            await seed_case(env, units_with(index, image.flip_bit(good[index], bit)), BOOT_CAUSE_SEED_CRC,
                            index, before)

        # type and index
        for change in ({"type": RECORD_SIGNATURES}, {"type": 0x17}, {"index": (index + 1) % 256},
                       {"index": index ^ 0x80}):
            await seed_case(env, units_with(index, block_with(seeds, index, **change)), BOOT_CAUSE_SEED_ORDER,
                            index, before)

        # count and zero seeds
        for wrong in {0, 1, 2, 3, 4, 255} - {count}:
            await seed_case(env, units_with(index, block_with(seeds, index, count=wrong)), BOOT_CAUSE_SEED_FIELD,
                            index, before)
        for slot in range(count):
            zeroed = list(seeds[3 * index:3 * index + count])
            zeroed[slot] = 0
            await seed_case(env, units_with(index, image.seed_block_record(index, zeroed)), BOOT_CAUSE_SEED_FIELD,
                            index, before)

    # checks in order: crc before type, type before count
    bad = image.seed_block_record(7, [0] * 3, count=9)
    await seed_case(env, units_with(4, image.flip_bit(image.with_record_fields(bad, type=0x02), 40)),
                    BOOT_CAUSE_SEED_CRC, 4, seeds[:12])
    await seed_case(env, units_with(4, bad), BOOT_CAUSE_SEED_ORDER, 4, seeds[:12])

    # two blocks swapped, and a block missing
    swapped = list(good)
    swapped[20], swapped[21] = swapped[21], swapped[20]
    await seed_case(env, seed_units(records, seeds, blocks=swapped), BOOT_CAUSE_SEED_ORDER, 20, seeds[:60])
    await seed_case(env, seed_units(records, seeds, blocks=good[:33] + good[34:]), BOOT_CAUSE_SEED_ORDER, 33,
                    seeds[:99])

    # a short image runs into erased flash past its end
    short = image.random_seeds(env.rng, 6)
    await seed_case(env, seed_units(records, short, seed_count=7), BOOT_CAUSE_SEED_CRC, 2, short)

    # a header count that makes a full block the last
    await seed_case(env, seed_units(records, seeds[:6], seed_count=5), BOOT_CAUSE_SEED_FIELD, 1, seeds[:3])

    # header seed count and seed blocks among the records
    await boot_and_check(env, seed_units(records, seeds, seed_count=rec.SEED_DEPTH + 1),
                         expect_cause=BOOT_CAUSE_HEADER_FIELD)
    await boot_and_check(env, seed_units(records, seeds, seed_count=0xFFFF), expect_cause=BOOT_CAUSE_HEADER_FIELD)
    await boot_and_check(env, seed_units(records, seeds, seed_count=1 << 10), expect_cause=BOOT_CAUSE_HEADER_FIELD)
    inside = records[:3] + [good[0]] + records[3:]
    obs, _ = await boot_and_check(env, seed_units(inside, seeds), expect_cause=BOOT_CAUSE_RECORD_TYPE)
    assert obs.status["failed_record"] == 3

    # an axi error on a seed block beat
    short = image.random_seeds(env.rng, 30)
    units = seed_units(records, short)
    for beat in (4 * (1 + len(records)), 4 * (1 + len(records) + 6) + 3):
        obs, _ = await boot_and_check(env, units, axi_error_unit=beat // 4, errors=[env.base + 8 * beat],
                                      expect_cause=BOOT_CAUSE_AXI_ERROR)
        assert obs.status["failed_record"] == 0

    # the watchdog while seed blocks are fetched
    env.load(units)
    await env.reset()
    pauser = cocotb.start_soon(count_beats_then_pause(env, 4 * (1 + len(records) + 3) + 2))
    await ClockCycles(dut.i_clk, 400)
    assert env.obs.done_cycle is None, "boot finished on a stalled flash"
    dut.i_watchdog_expired.value = 1
    obs = await env.wait_done()
    expected = expected_boot(units, env.build, watchdog_unit=env.obs.beats // 4)
    assert expected.cause == BOOT_CAUSE_WATCHDOG and expected.seeds == short[:9]
    check_outcome(obs, expected)
    assert obs.status["failed_record"] == 0
    env.flash.r_channel.pause = False
    dut.i_watchdog_expired.value = 0
    pauser.cancel()


async def seeded_range_case(env, bad, seed_count=30, passes=False):
    """A record among random ones, under a header and seed table of seed_count seeds."""
    records = image.random_records(env.rng, env.build, 7, capture_table=False, seed_count=seed_count)
    records[3] = bad
    units = seed_units(records, image.random_seeds(env.rng, seed_count))
    obs, expected = await boot_and_check(env, units, expect_cause=None if passes else BOOT_CAUSE_RANGE)
    if passes:
        assert expected.valid
    else:
        assert obs.status["failed_record"] == 3
        assert not seed_writes(obs), "seeds written after a failing record"


@cocotb.test()
async def test_seed_fields(dut):
    """The descriptor seed rules, every field at its limits (LR-2)."""
    env = Env(dut)

    # unused fields of a test without seeds
    await seeded_range_case(env, seeded_lbist(511, 0, 15), passes=True)
    await seeded_range_case(env, seeded_lbist(0, 0, 0, patterns=1, chain_length=1, interval_log=3), passes=True)

    # seed base plus count against the header
    await seeded_range_case(env, seeded_lbist(29, 1), passes=True)
    await seeded_range_case(env, seeded_lbist(30, 1))
    await seeded_range_case(env, seeded_lbist(0, 30), passes=True)
    await seeded_range_case(env, seeded_lbist(0, 31))
    await seeded_range_case(env, seeded_lbist(1, 30))
    await seeded_range_case(env, seeded_lbist(0, 1023))
    await seeded_range_case(env, seeded_lbist(0, 1), seed_count=0)
    await seeded_range_case(env, seeded_lbist(0, 512), seed_count=512, passes=True)
    await seeded_range_case(env, seeded_lbist(511, 1), seed_count=512, passes=True)
    await seeded_range_case(env, seeded_lbist(511, 2), seed_count=512)
    await seeded_range_case(env, seeded_lbist(0, 513), seed_count=512)

    # patterns per seed
    await seeded_range_case(env, seeded_lbist(0, 1, 8), passes=True)
    for log in (9, 15):
        await seeded_range_case(env, seeded_lbist(0, 1, log))

    # P * L at least 8
    for length, log, passes in ((1, 3, True), (1, 2, False), (2, 2, True), (2, 1, False), (4, 1, True),
                                (8, 0, True), (7, 0, False), (512, 0, True)):
        await seeded_range_case(env, seeded_lbist(0, 4, log, chain_length=length), passes=passes)

    # N * L at least 8, with seeds only
    for patterns, length, interval_log, passes in ((8, 1, 3, True), (7, 1, 3, False), (1, 8, 0, True),
                                                   (4, 2, 2, True), (3, 2, 2, False), (2, 4, 1, True),
                                                   (2, 3, 2, False), (3, 3, 2, True)):
        await seeded_range_case(env, seeded_lbist(0, 2, 3, patterns=patterns, chain_length=length,
                                                  interval_log=interval_log), passes=passes)
    await seeded_range_case(env, seeded_lbist(0, 0, 0, patterns=2, chain_length=3, interval_log=2), passes=True)

    # T = N + S * P at most 2^20
    top = rec.MAX_PATTERNS - rec.SEED_DEPTH * 256
    await seeded_range_case(env, seeded_lbist(0, 512, 8, patterns=top, interval_log=20, sig_base=255),
                            seed_count=512, passes=True)
    await seeded_range_case(env, seeded_lbist(0, 512, 8, patterns=top + 1, interval_log=20, sig_base=0),
                            seed_count=512)
    await seeded_range_case(env, seeded_lbist(0, 1, 0, patterns=rec.MAX_PATTERNS, interval_log=20))
    await seeded_range_case(env, seeded_lbist(0, 1, 0, patterns=rec.MAX_PATTERNS - 1, interval_log=20),
                            passes=True)

    # signatures for every interval of T
    for patterns, base, passes in ((8, 245, True), (8, 246, False), (9, 244, True), (9, 245, False)):
        await seeded_range_case(env, seeded_lbist(0, 10, 3, patterns=patterns, interval_log=3, sig_base=base),
                                passes=passes)

    # reserved bit 63, and bits 63 to 40 of every other kind
    await seeded_range_case(env, seeded_lbist(0, 0, 0, reserved_seed=1))
    await seeded_range_case(env, seeded_lbist(0, 1, 0, reserved_seed=1))
    others = [descriptor_record(KIND_MBIST, target=1, offline=1, weight=1, watchdog=1, builtin=1,
                                address_bits=4, data_width=8, read_latency=1)]
    if env.build.osc_en:
        others += [
            descriptor_record(KIND_TRIM, offline=1, weight=1, watchdog=1, target_count=5, window=1024),
            descriptor_record(KIND_TRACE, offline=1, weight=1, watchdog=1, window=1024, samples=3,
                              osc_high=1, pll_high=1),
        ]
    for unit in others:
        await seeded_range_case(env, unit, passes=True)
        payload = image.record_fields(unit)["payload"]
        for bit in range(40, 64):
            await seeded_range_case(env, image.with_record_fields(unit, payload=payload | (1 << bit)))

    # the model's own list of seed faults
    for kind, good in [(KIND_LBIST, seeded_lbist(2, 3, 2))] + [
            (rec.COMMON_LAYOUT.get(image.record_fields(unit)["payload"], "kind"), unit) for unit in others]:
        for change in image.seed_faults(kind, 30):
            await seeded_range_case(env, image.with_test_fields(good, **change))


def break_seed_block(rng, seeds, index):
    """One random fault in seed block index of a table."""
    count = min(3, len(seeds) - 3 * index)
    choice = rng.randrange(5)
    if choice == 0:
        return image.flip_bit(image.seed_blocks(seeds)[index], rng.randrange(256))
    if choice == 1:
        return block_with(seeds, index, type=rng.choice([0x00, 0x01, 0x06, 0x08, 0xFF]))
    if choice == 2:
        return block_with(seeds, index, index=(index + rng.randrange(1, 256)) % 256)
    if choice == 3:
        return block_with(seeds, index, count=rng.choice(sorted({0, 1, 2, 3, 4} - {count})))
    zeroed = list(seeds[3 * index:3 * index + count])
    zeroed[rng.randrange(count)] = 0
    return image.seed_block_record(index, zeroed)


@cocotb.test()
async def test_random_seed_images(dut):
    """Random images with seed tables and seeded tests, half of them with one fault."""
    env = Env(dut)
    causes = set()
    for _ in range(24):
        seed_count = env.rng.choice([1, 2, 3, 4, 5, 6, 7, 60, 511, 512, env.rng.randrange(1, 513)])
        count = env.rng.choice([0, 1, 9, 40, 128])
        seeds = image.random_seeds(env.rng, seed_count)
        records = image.random_records(env.rng, env.build, count, seed_count=seed_count)
        blocks = image.seed_blocks(seeds)
        fault = env.rng.random()
        if fault < 0.3:
            index = env.rng.randrange(len(blocks))
            blocks[index] = break_seed_block(env.rng, seeds, index)
        elif fault < 0.5 and count:
            position = env.rng.randrange(count)
            table = image.image_capture_table(records[:position])
            records[position] = image.break_record(env.rng, env.build, records[position], table)
        units = seed_units(records, seeds, env.rng, blocks=blocks, bypass=env.rng.randrange(2))
        obs, expected = await boot_and_check(env, units)
        if expected.valid:
            check_seed_ram(obs, seeds)
        causes.add(expected.cause)
    assert rec.BOOT_CAUSE_NONE in causes and causes & {BOOT_CAUSE_SEED_CRC, BOOT_CAUSE_SEED_ORDER, BOOT_CAUSE_SEED_FIELD}, \
        f"random images reached only causes {sorted(causes)}"


# dump buffer record and dump flag
async def dump_case(env, units_at, position, failing=None, cause=BOOT_CAUSE_RANGE):
    """Boots random records with the given units placed from position on; failing is the image
    index of the record that must fail, None for a good image."""
    records = image.random_records(env.rng, env.build, 8, capture_table=False)
    records[position:position] = units_at
    units = [header_for(records, env.rng)] + records
    obs, expected = await boot_and_check(env, units, expect_cause=None if failing is None else cause)
    if failing is None:
        assert expected.valid, f"image expected to pass fails with {expected.port_status()}"
    else:
        assert obs.status["failed_record"] == failing
        assert not obs.config_pulses
    return obs, expected


@cocotb.test()
async def test_dump_buffer_record(dut):
    """The dump buffer record loads the dump configuration of a good image, at any position,
    with its index and count unchecked, and fails on each of its range rules."""
    env = Env(dut)
    dump_record = image.dump_buffer_record

    # accepted, at the limits of every field
    values = {"base": 0x80000000, "size": 0x80000000, "limit": rec.MAX_DUMP_LIMIT, "timeout": 0xBEEF}
    for position, index, count in ((0, 0, 0), (4, 0xFF, 0xFF), (8, 0x5A, 0xA5)):
        obs, expected = await dump_case(env, [dump_record(**values, index=index, count=count)], position)
        assert expected.dump == values
    for base, size in ((0, 0xFFFFFF80), (0xFFFFFF80, 0x80), (0x12345680, 0), (0, 0)):
        values = {"base": base, "size": size, "limit": env.rng.randrange(rec.MAX_DUMP_LIMIT),
                  "timeout": env.rng.randrange(1 << 16)}
        _, expected = await dump_case(env, [dump_record(**values)], env.rng.randrange(9))
        assert expected.dump == values

    # without the record the configuration keeps its reset values
    _, expected = await dump_case(env, [], 0)
    assert expected.dump == rec.DUMP_CONFIG_RESET

    # low bits of base and size
    for bit in range(7):
        await dump_case(env, [dump_record(0x1000 | 1 << bit, 0x1000, 0, 0)], 2, failing=2)
        await dump_case(env, [dump_record(0x1000, 0x1000 | 1 << bit, 0, 0)], 5, failing=5)

    # base plus size above 2^32
    await dump_case(env, [dump_record(0x80000080, 0x80000000, 0, 0)], 1, failing=1)
    await dump_case(env, [dump_record(0xFFFFFF80, 0x100, 0, 0)], 3, failing=3)
    await dump_case(env, [dump_record(0x80, 0xFFFFFF80, 0, 0)], 3)

    # pattern limit above 2^20
    for limit in (rec.MAX_DUMP_LIMIT + 1, 0x001FFFFF, 0x80000000, 0xFFFFFFFF):
        await dump_case(env, [dump_record(0, 0x1000, limit, 0)], 4, failing=4)

    # reserved payload bits [191:112]
    for bit in (112, 127, 150, 191):
        await dump_case(env, [dump_record(0, 0x1000, 16, 16, reserved=1 << (bit - 112))], 6, failing=6)

    # a second record, equal or not, and a second one after a bad record stops at the first
    good = dump_record(0x4000, 0x4000, 64, 100)
    await dump_case(env, [good, good], 2, failing=3)
    await dump_case(env, [good, dump_record(0, 0x80, 1, 1)], 0, failing=1)
    await dump_case(env, [dump_record(0x40, 0x80, 1, 1), good], 0, failing=0)

    # a good record does not load when a later record fails, nor with a bad CRC of its own
    await dump_case(env, [good, image.record(RECORD_SIGNATURES, 0, 0, 0)], 1, failing=2)
    await dump_case(env, [image.flip_bit(good, 70)], 3, failing=3, cause=BOOT_CAUSE_RECORD_CRC)


def dump_flag_test(kind, retry, dump, **fields):
    """A test record of the given kind with the retry and dump flags as given."""
    flags = dict(retry=retry, dump=dump)
    if kind == KIND_LBIST:
        payload = rec.pack_desc(KIND_LBIST, target=5, offline=1, weight=1, watchdog=1, seed=3, patterns=40,
                                chain_length=8, interval_log=2, sig_base=0, **flags, **fields)
    elif kind == KIND_MBIST:
        payload = rec.pack_desc(KIND_MBIST, target=5, offline=1, weight=1, watchdog=1, builtin=1,
                                address_bits=4, data_width=8, read_latency=1, **flags, **fields)
    elif kind == KIND_TRIM:
        payload = rec.pack_desc(KIND_TRIM, offline=1, weight=1, watchdog=1, target_count=5, window=1024, **flags)
    else:
        payload = rec.pack_desc(KIND_TRACE, offline=1, weight=1, watchdog=1, window=1024, samples=3,
                                osc_high=1, pll_high=1, **flags)
    return image.record(RECORD_TEST, 0, 0, payload)


@cocotb.test()
async def test_dump_flag(dut):
    """Descriptor bit 9 passes only in an LBIST record with the retry flag, and is stored with
    the descriptor."""
    env = Env(dut)

    # LBIST with retry, stored with the flag
    obs, _ = await dump_case(env, [dump_flag_test(KIND_LBIST, retry=1, dump=1)], 3)
    flagged = [rec.unpack_desc(desc) for kind, _, desc in obs.writes
               if kind == "sched" and rec.COMMON_LAYOUT.get(desc, "dump")]
    assert len(flagged) == 1 and flagged[0]["retry"]

    # LBIST without retry
    await dump_case(env, [dump_flag_test(KIND_LBIST, retry=0, dump=1)], 0, failing=0)
    await dump_case(env, [dump_flag_test(KIND_LBIST, retry=0, dump=1, online=1)], 7, failing=7)

    # every other kind, with or without retry
    kinds = [KIND_MBIST] + ([KIND_TRIM, KIND_TRACE] if env.build.osc_en else [])
    for kind in kinds:
        for retry in (0, 1):
            await dump_case(env, [dump_flag_test(kind, retry=retry, dump=1)], 5, failing=5)
            await dump_case(env, [dump_flag_test(kind, retry=retry, dump=0)], 5)

    # the dump flag with a dump buffer record, and random tests with the flag set at random
    await dump_case(env, [image.dump_buffer_record(0x1000, 0x8000, 1 << 10, 0x400),
                          dump_flag_test(KIND_LBIST, retry=1, dump=1)], 1)
    for _ in range(4):
        records = image.random_records(env.rng, env.build, 24, capture_table=False)
        for position, unit in enumerate(records):
            fields = image.record_fields(unit)
            if fields["type"] == RECORD_TEST and env.rng.random() < 0.3:
                records[position] = image.with_record_fields(
                    unit, payload=rec.COMMON_LAYOUT.set(fields["payload"], "dump", 1))
        await boot_and_check(env, [header_for(records, env.rng)] + records)
