import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from env import unit_bench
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

KEY_FIRST = rec.KEY_FIRST
KEY_SECOND = rec.KEY_SECOND
ID_VALUE = rec.ID_VALUE

READ_ONLY = {ID, BOOT_STATUS, SESSION_STATUS, RESET_POLICY, RQ_STATUS, *RQ_DATA, FUSE_STATUS,
             TRIM_STATUS, BUILD, *CAPTURE_TABLE}
WRITE_ONLY = {KEY, SESSION_CTRL, FAULT_INJECT, RQ_POP, PARITY_INJECT}
MAPPED = {ID, KEY, LOCK, BOOT_STATUS, SESSION_STATUS, SESSION_CTRL, BUDGET, RESET_POLICY,
          FAULT_STATUS, FAULT_CLASS0, FAULT_CLASS1, FAULT_IRQ_EN, FAULT_INJECT, EVENT_STATUS,
          RQ_STATUS, RQ_THRESHOLD, *RQ_DATA, RQ_POP, PARITY_INJECT, QUIESCE_CFG, CLOCK_CFG,
          FUSE_CTRL, FUSE_STATUS, TRIM_STATUS, BUILD, *CAPTURE_TABLE}
WRITABLE = MAPPED - READ_ONLY
IDLE_ONLY = {SESSION_CTRL, BUDGET, QUIESCE_CFG, CLOCK_CFG}
CONFIG_REGS = {BUDGET, FAULT_CLASS0, FAULT_CLASS1, FAULT_IRQ_EN, RQ_THRESHOLD, QUIESCE_CFG,
               CLOCK_CFG, FUSE_CTRL}

SESSION_RESET = rec.SESSION_RESET
SESSION_BOOT = rec.SESSION_BOOT
SESSION_OFFLINE = rec.SESSION_OFFLINE
SESSION_IDLE = rec.SESSION_IDLE
SESSION_ONLINE = rec.SESSION_ONLINE
SESSION_CLOSING = rec.SESSION_CLOSING

NUM_FAULT_SRC = rec.NUM_FAULT_SOURCES
FAULT_KEY_SEQUENCE = rec.FAULT_KEY_SEQUENCE
FAULT_PARITY = rec.FAULT_PARITY
RQ_DEPTH = rec.RQ_DEPTH
NUM_PARTITIONS = rec.NUM_PARTITIONS
NUM_GROUPS = rec.NUM_GROUPS
NUM_ENGINES = rec.NUM_ENGINES

# packed ports of the unit
CONFIG = rec.CONFIG_LAYOUT
CONFIG_W = rec.CONFIG_LAYOUT.width
BOOT_STATUS_T = rec.BOOT_STATUS_PORT_LAYOUT
BOOT_CONFIG_T = rec.BOOT_CONFIG_LAYOUT
ONLINE_CMD_T = rec.ONLINE_CMD_LAYOUT


def pack(layout, values):
    return layout.pack(**{name: value & ((1 << layout.fields[name][1]) - 1) for name, value in values.items()})


def field(layout, word, name):
    return layout.get(word, name)


def parity(value):
    return bin(value).count("1") & 1


class RegsModel:
    """Register block as the interface specification describes it."""

    def __init__(self, online_en, repair_en, osc_en):
        self.online_en = online_en
        self.repair_en = repair_en
        self.osc_en = osc_en
        # inputs driven by the testbench
        self.fault_status = 0
        self.inject_status = 0
        self.session_event = 0
        self.boot_status = 0
        self.session_state = SESSION_RESET
        self.session_target = 0
        self.fuse_load_done = 0
        self.fuse_bad_count = 0
        self.trim_codes = 0
        self.capture_table = rec.CAPTURE_TABLE_RESET
        self.reset()

    def reset(self):
        self.locked = True
        self.armed = False
        self.config = {
            "budget": 0xFFF, "quiesce_debounce": 0x10, "quiesce_timeout": 0x10,
            "lock_timeout": 0x10, "clksel_timeout": 0x100, "reset_policy": 0,
            "fault_class": unit_bench.fault_class_reset(), "fault_irq_enable": 0, "session_irq_enable": 0,
            "queue_irq_enable": 0, "queue_threshold": 0, "fuse_program_enable": 0}
        self.stored_parity = parity(self.config_word())
        self.queue = deque()
        self.pulses = {}
        self.updates = {}
        self.cycle = 0
        self.mismatch_history = [False, False, False]
        self.alert_previous = False
        self.key_faults = 0
        self.same_cycle_push_pop = 0
        self.last_record_push_pop = 0

    def config_word(self):
        return pack(CONFIG, self.config)

    def mismatch(self):
        return parity(self.config_word()) != self.stored_parity

    def absent(self, address):
        return ((address == SESSION_CTRL and not self.online_en)
                or (address in (FUSE_CTRL, FUSE_STATUS) and not self.repair_en)
                or (address == TRIM_STATUS and not self.osc_en))

    def read_value(self, address):
        config = self.config
        if address not in MAPPED or address in WRITE_ONLY or self.absent(address):
            return 0
        if address == ID:
            return ID_VALUE
        if address == LOCK:
            return int(self.locked)
        if address == BOOT_STATUS:
            status = self.boot_status
            value = field(BOOT_STATUS_T, status, "done")
            value |= field(BOOT_STATUS_T, status, "valid") << 1
            value |= field(BOOT_STATUS_T, status, "fallback") << 2
            value |= field(BOOT_STATUS_T, status, "bypass") << 3
            value |= field(BOOT_STATUS_T, status, "cause") << 4
            value |= field(BOOT_STATUS_T, status, "failed_record") << 8
            value |= field(BOOT_STATUS_T, status, "entries") << 16
            return value
        if address == SESSION_STATUS:
            return self.session_state | (self.session_target << 4)
        if address == BUDGET:
            return config["budget"]
        if address == RESET_POLICY:
            return config["reset_policy"]
        if address == FAULT_STATUS:
            return self.fault_status | (self.inject_status << 30)
        if address == FAULT_CLASS0:
            return config["fault_class"] & 0xFFFFFFFF
        if address == FAULT_CLASS1:
            return config["fault_class"] >> 32
        if address == FAULT_IRQ_EN:
            return (config["fault_irq_enable"] | (config["session_irq_enable"] << 29)
                    | (config["queue_irq_enable"] << 30))
        if address == EVENT_STATUS:
            return self.session_event
        if address == RQ_STATUS:
            level = len(self.queue)
            return level | (int(level == 0) << 8) | (int(level == RQ_DEPTH) << 9)
        if address == RQ_THRESHOLD:
            return config["queue_threshold"]
        if address in RQ_DATA:
            if not self.queue:
                return 0
            return (self.queue[0] >> (32 * RQ_DATA.index(address))) & 0xFFFFFFFF
        if address == QUIESCE_CFG:
            return config["quiesce_debounce"] | (config["quiesce_timeout"] << 16)
        if address == CLOCK_CFG:
            return config["lock_timeout"] | (config["clksel_timeout"] << 16)
        if address == FUSE_CTRL:
            return config["fuse_program_enable"]
        if address == FUSE_STATUS:
            return self.fuse_load_done | (self.fuse_bad_count << 8)
        if address == TRIM_STATUS:
            return self.trim_codes
        if address == BUILD:
            return (int(self.online_en) | (int(self.repair_en) << 1) | (int(self.osc_en) << 2)
                    | (NUM_PARTITIONS << 8) | (NUM_GROUPS << 16) | (NUM_ENGINES << 24))
        if address in CAPTURE_TABLE:
            return rec.capture_table_registers(self.capture_table)[address]
        raise AssertionError(f"no read rule for {address:#x}")

    def write_error(self, address, data, strobe):
        if address == KEY:
            return False
        if address not in MAPPED or address in READ_ONLY or self.absent(address):
            return True
        if strobe != 0xF:
            return True
        if self.locked and address != LOCK:
            return True
        if address in IDLE_ONLY and self.session_state != SESSION_IDLE:
            return True
        if address == SESSION_CTRL and data & (1 << 8):
            target = data & 0x1F
            if target > 16 or (target == 16 and not self.osc_en):
                return True
        if address == RQ_POP and not self.queue:
            return True
        return False

    def access(self, address, write, data, strobe):
        """Called in the first access cycle; returns the expected response."""
        if not write:
            if address not in MAPPED:
                return True, 0
            return False, self.read_value(address)

        completion = self.cycle + 1
        pulses = self.pulses.setdefault(completion, {})
        updates = self.updates.setdefault(completion, [])

        # key sequence
        if address == KEY:
            first = strobe == 0xF and data == KEY_FIRST
            second = strobe == 0xF and data == KEY_SECOND
            if self.armed and second:
                updates.append(("unlock", None))
                updates.append(("armed", False))
            elif not self.armed and first:
                updates.append(("armed", True))
            else:
                pulses["key_fault"] = 1
                updates.append(("armed", False))
        else:
            if self.armed:
                pulses["key_fault"] = 1
            updates.append(("armed", False))

        error = self.write_error(address, data, strobe)
        if error or address == KEY:
            return error, 0

        if address == LOCK and data & 1:
            updates.append(("lock", None))
        elif address == SESSION_CTRL and data & (1 << 8):
            pulses["online_cmd"] = pack(ONLINE_CMD_T, {"valid": 1, "target": data & 0x1F})
        elif address == FAULT_STATUS:
            pulses["fault_clear"] = data & ((1 << NUM_FAULT_SRC) - 1)
            pulses["inject_clear"] = (data >> 30) & 3
        elif address == FAULT_INJECT:
            pulses["inject_set"] = data & 3
        elif address == EVENT_STATUS:
            pulses["event_clear"] = data & 1
        elif address == RQ_POP:
            updates.append(("pop", None))
        elif address == PARITY_INJECT and data & 1:
            updates.append(("flip", None))
        elif address in CONFIG_REGS:
            updates.append(("config", (address, data)))
        return False, 0

    def apply_config_write(self, address, data):
        config = self.config
        if address == BUDGET:
            config["budget"] = data & 0xFFF
        elif address == FAULT_CLASS0:
            config["fault_class"] = (config["fault_class"] & ~0xFFFFFFFF) | data
        elif address == FAULT_CLASS1:
            config["fault_class"] = (config["fault_class"] & 0xFFFFFFFF) | ((data & 3) << 32)
        elif address == FAULT_IRQ_EN:
            config["fault_irq_enable"] = data & ((1 << NUM_FAULT_SRC) - 1)
            config["session_irq_enable"] = (data >> 29) & 1
            config["queue_irq_enable"] = (data >> 30) & 1
        elif address == RQ_THRESHOLD:
            config["queue_threshold"] = data & 0x7F
        elif address == QUIESCE_CFG:
            config["quiesce_debounce"] = data & 0xFFFF
            config["quiesce_timeout"] = data >> 16
        elif address == CLOCK_CFG:
            config["lock_timeout"] = data & 0xFFFF
            config["clksel_timeout"] = data >> 16
        elif address == FUSE_CTRL:
            config["fuse_program_enable"] = data & 1
        self.stored_parity = parity(self.config_word())

    def clock(self, push, record, boot_config):
        """End of the current cycle: apply its writes, push and boot load."""
        level_before = len(self.queue)
        threshold_before = self.config["queue_threshold"]
        popped = False
        for kind, argument in self.updates.pop(self.cycle, []):
            if kind == "armed":
                self.armed = argument
            elif kind == "unlock":
                self.locked = False
            elif kind == "lock":
                self.locked = True
            elif kind == "pop":
                self.queue.popleft()
                popped = True
            elif kind == "flip":
                self.stored_parity ^= 1
            elif kind == "config":
                self.apply_config_write(*argument)
        if push:
            assert len(self.queue) < RQ_DEPTH or popped
            if popped:
                self.same_cycle_push_pop += 1
                self.last_record_push_pop += int(not self.queue)
            self.queue.append(record)
        if boot_config is not None:
            for name in ("budget", "quiesce_debounce", "quiesce_timeout", "lock_timeout",
                         "clksel_timeout", "reset_policy"):
                self.config[name] = field(BOOT_CONFIG_T, boot_config, name)
            self.stored_parity = parity(self.config_word())
        self.pulses.pop(self.cycle, None)
        self.mismatch_history = self.mismatch_history[1:] + [self.mismatch()]
        self.alert_previous = threshold_before != 0 and level_before >= threshold_before
        self.cycle += 1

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
            "o_rq_level": len(self.queue),
            "o_fault_clear": pulses.get("fault_clear", 0),
            "o_inject_clear": pulses.get("inject_clear", 0),
            "o_inject_set": pulses.get("inject_set", 0),
            "o_event_clear": pulses.get("event_clear", 0),
            "o_online_cmd": pulses.get("online_cmd", 0) if self.online_en else 0,
            "o_fault_events": events,
            "o_queue_alert": int(self.alert_previous),
        }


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

    # setup
    def drive_idle_inputs(self):
        for name in ("i_psel", "i_penable", "i_pwrite", "i_paddr", "i_pwdata", "i_pstrb",
                     "i_pprot", "i_fault_status", "i_inject_status", "i_session_event",
                     "i_boot_status", "i_boot_config_valid", "i_boot_config", "i_session_state",
                     "i_session_target", "i_push_valid", "i_push_record", "i_fuse_load_done",
                     "i_fuse_bad_count", "i_trim_codes"):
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
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.pusher())
        dut.i_rst_n.value = 1
        await FallingEdge(dut.i_clk)

    async def monitor(self):
        dut = self.dut
        model = self.model
        while True:
            await RisingEdge(dut.i_clk)
            if not int(dut.i_rst_n.value):
                model.reset()
                continue
            push = int(dut.i_push_valid.value)
            record = int(dut.i_push_record.value)
            boot = int(dut.i_boot_config.value) if int(dut.i_boot_config_valid.value) else None
            model.clock(push, record, boot)
            await FallingEdge(dut.i_clk)
            if not int(dut.i_rst_n.value):
                continue
            unit_bench.check_outputs(dut, model.cycle, model.expected_outputs())
            events = int(dut.o_fault_events.value)
            self.parity_events += (events >> FAULT_PARITY) & 1
            self.key_events += (events >> FAULT_KEY_SEQUENCE) & 1
            self.checked_cycles += 1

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
        assert int(dut.o_pready.value) == 0, "o_pready high in the setup phase"

        await FallingEdge(dut.i_clk)
        dut.i_penable.value = 1
        assert int(dut.o_pready.value) == 0, "o_pready high in the first access cycle"
        expected_error, expected_data = self.model.access(address, write, data, strobe)
        if write and address == RQ_POP:
            if self.push_on_completion:
                self.forced_pushes.add(self.model.cycle + 1)
            if self.push_before_completion:
                self.forced_pushes.add(self.model.cycle)

        await FallingEdge(dut.i_clk)
        assert int(dut.o_pready.value) == 1, "o_pready low in the second access cycle"
        error = int(dut.o_pslverr.value)
        read_data = int(dut.o_prdata.value)
        kind = "write" if write else "read"
        assert error == int(expected_error), (
            f"{kind} {address:#05x} data {data:#x} strobe {strobe:#x}: pslverr {error}, "
            f"expected {int(expected_error)}")
        if not write:
            assert read_data == expected_data, (
                f"read {address:#05x}: {read_data:#010x}, expected {expected_data:#010x}")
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

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.i_clk)

    # testbench inputs, applied with the model's copy
    def set_session(self, state, target=0):
        self.model.session_state = state
        self.model.session_target = target
        self.dut.i_session_state.value = state
        self.dut.i_session_target.value = target

    def set_status(self, **values):
        for name, value in values.items():
            setattr(self.model, name, value)
            getattr(self.dut, "i_" + name).value = value

    def set_capture_table(self, table):
        self.model.capture_table = tuple(table)
        self.dut.i_capture_table.value = rec.capture_table_port(table)

    async def boot_load(self, values):
        await FallingEdge(self.dut.i_clk)
        self.dut.i_boot_config.value = pack(BOOT_CONFIG_T, values)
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
    assert len(dut.o_config) == CONFIG_W
    expected = {ID: ID_VALUE, LOCK: 1, BUDGET: 0xFFF, RESET_POLICY: 0, FAULT_STATUS: 0,
                FAULT_CLASS0: 0x95555555, FAULT_CLASS1: 0x1, FAULT_IRQ_EN: 0, EVENT_STATUS: 0,
                RQ_STATUS: 0x100, RQ_THRESHOLD: 0, QUIESCE_CFG: 0x00100010,
                CLOCK_CFG: 0x01000010, FUSE_CTRL: 0, BOOT_STATUS: 0, SESSION_STATUS: 0,
                **{address: rec.REGISTER_RESET[address] for address in CAPTURE_TABLE}}
    for address in sorted(MAPPED):
        data, error = await bench.read(address)
        assert error == 0
        if address in expected:
            assert data == expected[address], f"{address:#x} resets to {data:#x}"
    build = (int(model.online_en) | (int(model.repair_en) << 1) | (int(model.osc_en) << 2)
             | 0x08101000)
    data, _ = await bench.read(BUILD)
    assert data == build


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
    cocotb.start_soon(bench.monitor())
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
        bench.set_status(fault_status=random.getrandbits(NUM_FAULT_SRC),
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
            await bench.write(RQ_POP, random.getrandbits(32))
            bench.push_on_completion = False
    assert model.same_cycle_push_pop >= 50, model.same_cycle_push_pop

    # every cycle a push while popping
    bench.push_rate = 1.0
    for _ in range(20):
        await bench.write(RQ_POP, 0)
    bench.push_rate = 0.0
    while model.queue:
        await bench.read(RQ_DATA[0])
        await bench.write(RQ_POP, 0)
    data, _ = await bench.read(RQ_STATUS)
    assert data == 0x100
    assert await bench.write(RQ_POP, 0) == 1

    # pops of the last record meeting a push
    await bench.write(RQ_THRESHOLD, 1)
    bench.push_on_completion = True
    for _ in range(3):
        bench.forced_pushes.add(model.cycle + 1)
        await bench.cycles(2)
        assert len(model.queue) == 1
        for _ in range(5):
            await bench.write(RQ_POP, 0)
            for address in RQ_DATA:
                await bench.read(address)
        bench.push_on_completion = False
        await bench.write(RQ_POP, 0)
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
            await bench.write(RQ_POP, 0)
            await bench.read(random.choice(RQ_DATA))
        bench.push_before_completion = False
        while model.queue:
            await bench.write(RQ_POP, 0)
        bench.push_before_completion = True
    bench.push_before_completion = False

    # random pushes and pops near empty
    bench.push_rate = 0.1
    for _ in range(100):
        if model.queue:
            await bench.write(RQ_POP, 0)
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
    addresses = sorted(MAPPED) + [0x078, 0x0FC, 0xFFC, 0x001, 0x016, 0x072]
    for step in range(1500):
        if step % 100 == 0:
            bench.set_session(random.choice([SESSION_IDLE, SESSION_IDLE, SESSION_ONLINE,
                                             SESSION_BOOT]), random.getrandbits(5))
            bench.set_status(fault_status=random.getrandbits(NUM_FAULT_SRC),
                             trim_codes=random.getrandbits(16))
            bench.set_capture_table(random_capture_table())
            bench.push_rate = random.choice([0.0, 0.05, 0.3, 0.9])
        if step % 250 == 10 and model.session_state == SESSION_BOOT:
            await bench.boot_load({"budget": random.getrandbits(12),
                                   "reset_policy": random.getrandbits(32),
                                   "lock_timeout": random.getrandbits(16)})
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
            else:
                data = random.getrandbits(32)
            strobe = 0xF if random.random() < 0.85 else random.getrandbits(4)
            await bench.access(address, True, data, strobe)
    assert bench.checked_cycles > 4000
    assert bench.key_events > 0 and bench.parity_events > 0
