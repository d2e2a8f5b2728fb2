import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from env import unit_bench
from model.debug import fault_class_reset
from model import records as rec
from model.records import (CLASS_NONE, CLASS_RECOVERABLE, CLASS_UNRECOVERABLE, FAULT_BOOT_WATCHDOG,
                           FAULT_PARITY, NUM_SLOTS)

FAULT_DUMP = rec.FAULT_DUMP
NUM_FAULT_SRC = rec.NUM_FAULT_SOURCES
WATCHDOG_UNIT = rec.WDOG_UNIT_CYCLES
BOOT_WATCHDOG_CYCLES = int(os.environ.get("BOOT_WATCHDOG_CYCLES", "3000"))
SOURCES_MASK = (1 << NUM_FAULT_SRC) - 1
UNITS = ("regs", "boot", "sched", "part", "clk", "march", "bira", "osc", "dump")
NUM_PARTITIONS = rec.NUM_PARTITIONS


CONFIG_LAYOUT = rec.CONFIG_LAYOUT


def pack_config(**values):
    return CONFIG_LAYOUT.pack(**values)


def class_reset():
    """Every source recoverable but parity, as out of reset."""
    return fault_class_reset()


class FaultModel:
    """Fault unit as the unit contract describes it, one step per clock."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.cycle = 0
        self.status = 0
        self.inject = 0
        self.session_event = 0
        self.rec = 0
        self.unrec = 0
        self.irq = 0
        self.boot_finished = False
        self.boot_expired = False
        self.boot_event = False
        self.deadlines = {}
        self.expired = 0
        self.expiries = []

    def step(self, inputs):
        """Takes the inputs of the current cycle and moves to the next."""
        config = inputs["config"]
        classes = [(config["fault_class"] >> (2 * source)) & 3 for source in range(NUM_FAULT_SRC)]
        recoverable = sum(1 << source for source, code in enumerate(classes)
                          if code == CLASS_RECOVERABLE and source != FAULT_PARITY)
        unrecoverable = sum(1 << source for source, code in enumerate(classes)
                            if code == CLASS_UNRECOVERABLE or source == FAULT_PARITY)

        # lines and interrupt are registered from this cycle's sticky state
        rec = int(bool(self.status & recoverable) or bool(self.inject & 1))
        unrec = int(bool(self.status & unrecoverable) or bool(self.inject & 2))
        irq = int(bool(self.status & config["fault_irq_enable"])
                  or bool(self.session_event and config["session_irq_enable"])
                  or bool(inputs["queue_alert"] and config["queue_irq_enable"]))

        events = 0
        for unit in UNITS:
            events |= inputs[unit]
        if self.boot_event:
            events |= 1 << FAULT_BOOT_WATCHDOG
        status = (self.status & ~inputs["fault_clear"]) | events
        inject = (self.inject & ~inputs["inject_clear"]) | inputs["inject_set"]
        session_event = int((self.session_event and not inputs["event_clear"])
                            or inputs["session_done"])

        # boot watchdog, cycle 0 is the first cycle after reset
        self.boot_event = False
        if inputs["boot_done"] and inputs["fuse_load_done"] and not self.boot_expired:
            self.boot_finished = True
        if not self.boot_finished and not self.boot_expired and \
                self.cycle + 1 >= BOOT_WATCHDOG_CYCLES:
            self.boot_expired = True
            self.boot_event = True

        # test watchdogs expire bound*1024 cycles after the start pulse, and every held cycle of
        # an LBIST slot after its start moves the expiry one cycle later
        for slot in range(NUM_SLOTS):
            if inputs["done_valid"] >> slot & 1:
                self.deadlines.pop(slot, None)
        for slot in list(self.deadlines):
            if slot < NUM_PARTITIONS and inputs["lbist_held"] >> slot & 1:
                self.deadlines[slot] += 1
        for slot in range(NUM_SLOTS):
            if inputs["start_valid"] >> slot & 1:
                bound = inputs["bound"] or 1 << 16
                self.deadlines[slot] = self.cycle + bound * WATCHDOG_UNIT
        self.expired = 0
        for slot, deadline in list(self.deadlines.items()):
            if deadline == self.cycle + 1:
                self.expired |= 1 << slot
                self.expiries.append((slot, deadline))
                del self.deadlines[slot]

        self.status, self.inject, self.session_event = status, inject, session_event
        self.rec, self.unrec, self.irq = rec, unrec, irq
        self.cycle += 1

    def outputs(self):
        return {
            "o_fault_status": self.status,
            "o_inject_status": self.inject,
            "o_session_event": self.session_event,
            "o_fault_rec": self.rec,
            "o_fault_unrec": self.unrec,
            "o_irq": self.irq,
            "o_boot_watchdog_expired": int(self.boot_expired),
            "o_watchdog_expired": self.expired,
        }


def default_config():
    return {"fault_class": class_reset(), "fault_irq_enable": 0, "session_irq_enable": 0,
            "queue_irq_enable": 0, "budget": 0xFFF}


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.model = FaultModel()
        self.config = default_config()
        self.inputs = {}
        self.observed = []
        self.clear_inputs()

    def clear_inputs(self):
        """Pulses return to zero, levels keep their value."""
        levels = {name: self.inputs.get(name, 0)
                  for name in ("done_valid", "boot_done", "fuse_load_done", "lbist_held")}
        self.inputs = {unit: 0 for unit in UNITS}
        self.inputs.update(fault_clear=0, inject_set=0, inject_clear=0, event_clear=0,
                           session_done=0, queue_alert=0, start_valid=0, bound=0, **levels)

    def drive(self):
        dut = self.dut
        inputs = self.inputs
        for unit in UNITS:
            getattr(dut, f"i_{unit}_events").value = inputs[unit]
        dut.i_fault_clear.value = inputs["fault_clear"]
        dut.i_inject_set.value = inputs["inject_set"]
        dut.i_inject_clear.value = inputs["inject_clear"]
        dut.i_event_clear.value = inputs["event_clear"]
        dut.i_session_done.value = inputs["session_done"]
        dut.i_queue_alert.value = inputs["queue_alert"]
        dut.i_start_valid.value = inputs["start_valid"]
        entry, weight = random.getrandbits(7), random.getrandbits(8)
        desc = rec.COMMON_LAYOUT.pack(watchdog=inputs["bound"], weight=weight)
        dut.i_start.value = rec.START_LAYOUT.pack(desc=desc, entry=entry)
        dut.i_done_valid.value = inputs["done_valid"]
        dut.i_lbist_held.value = inputs["lbist_held"]
        dut.i_boot_done.value = inputs["boot_done"]
        dut.i_fuse_load_done.value = inputs["fuse_load_done"]
        dut.i_config.value = pack_config(**self.config)

    async def start(self):
        dut = self.dut
        assert len(dut.i_config) == CONFIG_LAYOUT.width and len(dut.i_start) == rec.START_W
        Clock(dut.i_clk, 2500, unit="ps").start()
        cocotb.start_soon(self.monitor())
        await self.reset()

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        self.inputs["done_valid"] = 0
        self.inputs["boot_done"] = 0
        self.inputs["fuse_load_done"] = 0
        self.inputs["lbist_held"] = 0
        self.clear_inputs()
        self.drive()
        self.applied = dict(self.inputs)
        self.applied_config = dict(self.config)
        for _ in range(3):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    async def monitor(self):
        dut = self.dut
        model = self.model
        while True:
            await RisingEdge(dut.i_clk)
            if not int(dut.i_rst_n.value):
                model.reset()
                continue
            model.step(dict(self.applied, config=dict(self.applied_config)))
            await FallingEdge(dut.i_clk)
            unit_bench.check_outputs(dut, model.cycle, model.outputs())
            expired = int(dut.o_watchdog_expired.value)
            for slot in range(NUM_SLOTS):
                if expired >> slot & 1:
                    self.observed.append((slot, model.cycle))

    async def cycle(self, **values):
        """Drives one cycle of inputs; pulses fall back to zero afterwards."""
        await FallingEdge(self.dut.i_clk)
        self.clear_inputs()
        self.inputs.update(values)
        self.drive()
        self.applied = dict(self.inputs)
        self.applied_config = dict(self.config)

    async def idle(self, count):
        for _ in range(count):
            await self.cycle()


async def new_bench(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


@cocotb.test()
async def watchdog_expiry(dut):
    bench = await new_bench(dut)
    bench.inputs["boot_done"] = bench.inputs["fuse_load_done"] = 1
    starts = []
    for index, slot in enumerate([0, 5, 16, 23, 24, 9, 17]):
        bound = 1 + index % 3
        await bench.cycle(start_valid=1 << slot, bound=bound)
        starts.append((slot, bench.model.cycle, bound))
        await bench.idle(1 + index)
    await bench.idle(3 * WATCHDOG_UNIT + 20)

    # every pulse lies exactly bound*1024 cycles after its start pulse, and only once
    expected = sorted((slot, cycle + bound * WATCHDOG_UNIT) for slot, cycle, bound in starts)
    assert sorted(bench.observed) == expected, (bench.observed, expected)


@cocotb.test()
async def watchdog_stopped_by_done(dut):
    bench = await new_bench(dut)
    bench.inputs["boot_done"] = bench.inputs["fuse_load_done"] = 1
    model = bench.model

    # completion one or two cycles before the bound, and long before it
    for slot, early in ((3, 2), (18, 1), (24, 500)):
        await bench.cycle(start_valid=1 << slot, bound=1)
        start = model.cycle
        await bench.idle(WATCHDOG_UNIT - early - 1)
        bench.inputs["done_valid"] |= 1 << slot
        await bench.idle(3)
        bench.inputs["done_valid"] &= ~(1 << slot)
        await bench.idle(WATCHDOG_UNIT)
        assert all(observed_slot != slot for observed_slot, _ in bench.observed), (start, bench.observed, model.cycle)

    # a retry restarts the watchdog from its own start pulse
    await bench.cycle(start_valid=1 << 7, bound=2)
    await bench.idle(1500)
    bench.inputs["done_valid"] |= 1 << 7
    await bench.idle(2)
    bench.inputs["done_valid"] = 0
    await bench.cycle(start_valid=1 << 7, bound=1)
    restart = model.cycle
    await bench.idle(WATCHDOG_UNIT + 10)
    assert bench.observed == [(7, restart + WATCHDOG_UNIT)], bench.observed


@cocotb.test()
async def sticky_status_and_clear(dut):
    bench = await new_bench(dut)
    bench.inputs["boot_done"] = bench.inputs["fuse_load_done"] = 1
    for _ in range(400):
        values = {}
        for unit in UNITS:
            if random.random() < 0.05:
                values[unit] = 1 << random.randrange(NUM_FAULT_SRC)
        if random.random() < 0.2:
            values["fault_clear"] = random.getrandbits(NUM_FAULT_SRC)
        if random.random() < 0.05:
            values["inject_set"] = random.getrandbits(2)
        if random.random() < 0.1:
            values["inject_clear"] = random.getrandbits(2)
        await bench.cycle(**values)

    # a set and a clear of the same bit in one cycle leave it set
    await bench.cycle(march=0x5, fault_clear=SOURCES_MASK, inject_set=3, inject_clear=3)
    await bench.idle(2)
    assert int(dut.o_fault_status.value) & 0x5 == 0x5
    assert int(dut.o_inject_status.value) == 3
    await bench.cycle(fault_clear=SOURCES_MASK, inject_clear=3)
    await bench.idle(2)
    assert int(dut.o_fault_status.value) == 0 and int(dut.o_inject_status.value) == 0


@cocotb.test()
async def class_to_lines(dut):
    bench = await new_bench(dut)
    bench.inputs["boot_done"] = bench.inputs["fuse_load_done"] = 1
    for trial in range(60):
        bench.config["fault_class"] = random.getrandbits(2 * NUM_FAULT_SRC)
        source = random.randrange(NUM_FAULT_SRC)
        unit = random.choice(UNITS)
        await bench.cycle(**{unit: 1 << source})
        await bench.idle(3)
        code = (bench.config["fault_class"] >> (2 * source)) & 3
        rec = int(dut.o_fault_rec.value)
        unrec = int(dut.o_fault_unrec.value)
        if source == FAULT_PARITY:
            assert (rec, unrec) == (0, 1)
        else:
            assert rec == int(code == CLASS_RECOVERABLE)
            assert unrec == int(code == CLASS_UNRECOVERABLE)
        await bench.cycle(fault_clear=SOURCES_MASK)
        await bench.idle(3)
        assert (int(dut.o_fault_rec.value), int(dut.o_fault_unrec.value)) == (0, 0)

    # parity stays unrecoverable when its class says recoverable or none
    for code in (CLASS_NONE, CLASS_RECOVERABLE, 3):
        bench.config["fault_class"] = code << (2 * FAULT_PARITY)
        await bench.cycle(sched=1 << FAULT_PARITY)
        await bench.idle(3)
        assert (int(dut.o_fault_rec.value), int(dut.o_fault_unrec.value)) == (0, 1)
        await bench.cycle(fault_clear=SOURCES_MASK)
        await bench.idle(3)


@cocotb.test()
async def injection(dut):
    bench = await new_bench(dut)
    bench.inputs["boot_done"] = bench.inputs["fuse_load_done"] = 1
    bench.config["fault_class"] = 0
    await bench.cycle(inject_set=1)
    await bench.idle(3)
    assert (int(dut.o_fault_rec.value), int(dut.o_fault_unrec.value)) == (1, 0)
    await bench.cycle(inject_set=2)
    await bench.idle(3)
    assert (int(dut.o_fault_rec.value), int(dut.o_fault_unrec.value)) == (1, 1)
    await bench.cycle(inject_clear=1)
    await bench.idle(3)
    assert (int(dut.o_fault_rec.value), int(dut.o_fault_unrec.value)) == (0, 1)
    await bench.cycle(inject_clear=2)
    await bench.idle(3)
    assert (int(dut.o_fault_rec.value), int(dut.o_fault_unrec.value)) == (0, 0)


@cocotb.test()
async def session_event_and_irq(dut):
    bench = await new_bench(dut)
    bench.inputs["boot_done"] = bench.inputs["fuse_load_done"] = 1
    await bench.cycle(session_done=1)
    await bench.idle(3)
    assert int(dut.o_session_event.value) == 1 and int(dut.o_irq.value) == 0
    bench.config["session_irq_enable"] = 1
    await bench.idle(3)
    assert int(dut.o_irq.value) == 1
    await bench.cycle(event_clear=1, session_done=1)
    await bench.idle(3)
    assert int(dut.o_session_event.value) == 1
    await bench.cycle(event_clear=1)
    await bench.idle(3)
    assert int(dut.o_irq.value) == 0

    bench.config["queue_irq_enable"] = 1
    for _ in range(5):
        await bench.cycle(queue_alert=1)
    assert int(dut.o_irq.value) == 1
    await bench.idle(2)
    assert int(dut.o_irq.value) == 0

    for _ in range(300):
        bench.config["fault_irq_enable"] = random.getrandbits(NUM_FAULT_SRC)
        bench.config["session_irq_enable"] = random.getrandbits(1)
        bench.config["queue_irq_enable"] = random.getrandbits(1)
        values = {"queue_alert": random.getrandbits(1)}
        if random.random() < 0.1:
            values[random.choice(UNITS)] = random.getrandbits(NUM_FAULT_SRC)
        if random.random() < 0.1:
            values["fault_clear"] = random.getrandbits(NUM_FAULT_SRC)
        if random.random() < 0.05:
            values["session_done"] = 1
        if random.random() < 0.05:
            values["event_clear"] = 1
        await bench.cycle(**values)


@cocotb.test()
async def boot_watchdog_expiry(dut):
    bench = await new_bench(dut)
    model = bench.model
    first = None
    # the fuse load alone finishing does not stop it
    bench.inputs["fuse_load_done"] = 1
    while model.cycle < BOOT_WATCHDOG_CYCLES + 20:
        await bench.cycle()
        if first is None and int(dut.o_boot_watchdog_expired.value):
            first = model.cycle
    assert first == BOOT_WATCHDOG_CYCLES
    assert int(dut.o_fault_status.value) >> FAULT_BOOT_WATCHDOG & 1

    # sticky until reset, and the fault is raised once
    bench.inputs["boot_done"] = 1
    await bench.cycle(fault_clear=SOURCES_MASK)
    await bench.idle(20)
    assert int(dut.o_boot_watchdog_expired.value) == 1
    assert int(dut.o_fault_status.value) == 0

    # boot and fuse load done one cycle before the bound stop it
    await bench.reset()
    bench.inputs["boot_done"] = 0
    bench.inputs["fuse_load_done"] = 0
    while model.cycle < BOOT_WATCHDOG_CYCLES - 2:
        await bench.cycle()
    bench.inputs["boot_done"] = bench.inputs["fuse_load_done"] = 1
    await bench.idle(100)
    assert int(dut.o_boot_watchdog_expired.value) == 0, (model.cycle, model.boot_finished)
    assert int(dut.o_fault_status.value) == 0


@cocotb.test()
async def random_mix(dut):
    bench = await new_bench(dut)
    bench.inputs["boot_done"] = bench.inputs["fuse_load_done"] = 1
    running = {}
    for _ in range(6000):
        values = {}
        if random.random() < 0.02:
            values[random.choice(UNITS)] = random.getrandbits(NUM_FAULT_SRC)
        if random.random() < 0.02:
            values["fault_clear"] = random.getrandbits(NUM_FAULT_SRC)
        if random.random() < 0.01:
            values["inject_set"] = random.getrandbits(2)
        if random.random() < 0.01:
            values["inject_clear"] = random.getrandbits(2)
        if random.random() < 0.01:
            bench.config["fault_class"] = random.getrandbits(2 * NUM_FAULT_SRC)
            bench.config["fault_irq_enable"] = random.getrandbits(NUM_FAULT_SRC)
        # slots start while idle and complete at random
        done = bench.inputs["done_valid"]
        for slot in list(running):
            if random.random() < 0.0008:
                done |= 1 << slot
        for slot in range(NUM_SLOTS):
            if done >> slot & 1 and random.random() < 0.5:
                done &= ~(1 << slot)
                running.pop(slot, None)
        bench.inputs["done_valid"] = done
        if random.random() < 0.05:
            bench.inputs["lbist_held"] = random.getrandbits(rec.NUM_PARTITIONS) & random.getrandbits(rec.NUM_PARTITIONS)
        idle_slots = [slot for slot in range(NUM_SLOTS) if slot not in running
                      and not done >> slot & 1]
        if idle_slots and random.random() < 0.02:
            slot = random.choice(idle_slots)
            running[slot] = True
            values["start_valid"] = 1 << slot
            values["bound"] = random.choice([1, 2, 3])
        await bench.cycle(**values)
    assert len(bench.model.expiries) > 5


@cocotb.test()
async def watchdog_pause(dut):
    """Held cycles of an LBIST slot are not counted, including one on the cycle before the expiry,
    while the held bits of other partitions and the other slots' watchdogs are unaffected."""
    bench = await new_bench(dut)
    bench.inputs["boot_done"] = bench.inputs["fuse_load_done"] = 1
    model = bench.model
    slots = (2, 11, 16, 24)
    starts = {}
    for slot in slots:
        await bench.cycle(start_valid=1 << slot, bound=1)
        starts[slot] = model.cycle
    held = {slot: 0 for slot in slots}

    # bursts on partitions 2 and 5 (5 idle), and partition 11 held from the cycle that would
    # decide its expiry; the inputs driven now are taken in the model's next cycle
    while model.cycle < starts[slots[-1]] + 2 * WATCHDOG_UNIT:
        cycle = model.cycle + 1
        bits = 0
        if (cycle // 37) % 3 == 0:
            bits |= 1 << 2 | 1 << 5
        if starts[11] + WATCHDOG_UNIT - 1 <= cycle < starts[11] + WATCHDOG_UNIT + 6:
            bits |= 1 << 11
        for slot in slots:
            if bits >> slot & 1 and slot < rec.NUM_PARTITIONS and \
                    cycle < starts[slot] + WATCHDOG_UNIT + held[slot]:
                held[slot] += 1
        await bench.cycle(lbist_held=bits)

    expected = sorted((slot, starts[slot] + WATCHDOG_UNIT + held[slot]) for slot in slots)
    assert sorted(bench.observed) == expected, (bench.observed, expected)
    assert held[2] > 100 and held[11] == 7 and held[16] == held[24] == 0


@cocotb.test()
async def dump_source(dut):
    """The scan dump source is set from the dump unit's events and drives the recoverable line."""
    bench = await new_bench(dut)
    bench.inputs["boot_done"] = bench.inputs["fuse_load_done"] = 1
    await bench.cycle(dump=1 << FAULT_DUMP)
    await bench.idle(3)
    assert int(dut.o_fault_status.value) == 1 << FAULT_DUMP
    assert (int(dut.o_fault_rec.value), int(dut.o_fault_unrec.value)) == (1, 0)
