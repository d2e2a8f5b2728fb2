import json
import logging
import os
import random
from collections import Counter
from dataclasses import replace
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge, ValueChange

from env import dump_check, offline
from env.bench import PLL_OBS_PERIOD_PS, Bench
from env.clocks import Pll
from env.dump_check import DumpEntry, DumpScenario
from env.flash import Flash
from env.scan import port_activity
from env.scenario import MbistEntry, TraceEntry, TrimEntry, osc_detail_check, record_status
from env.scoreboard import FIELDS, compare
from env.seeds import MIN_SEED_SHIFTS, SeededLbistEntry, draw_seed_fields, random_seeds
from model import bira, dump, image, lbist, march, regfile, sched, tcam
from model import records as rec

CYCLE_NS = 2.5
OSC_WINDOW = 256
SESSION_LIMIT = 600_000
log = logging.getLogger("cocotb.random")

MATS_PLUS = (
    (march.UP, ((0, 0),)),
    (march.UP, ((1, 0), (0, 1))),
    (march.DOWN, ((1, 1), (0, 0))),
)
PROGRAMS = {"builtin": (True, march.MARCH_C_MINUS, 0), "mats": (False, MATS_PLUS, 0),
            "march_c": (False, march.MARCH_C_MINUS, 8)}
# programs of one class, for ranges of register files or of TCAMs
CLASS_PROGRAMS = {
    "two_port": (False, (march.element("up", "w0"), march.two_port("up", "r0", "w1"), march.two_port("down", "r1", "w0"),
                         march.element("up", "r0")), 14),
    "searches": (False, march.TCAM_PROGRAM[12:], 18),
}
# ranges over positions 9 to 15, which hold SRAMs, register files and TCAMs
CLASS_SHAPES = {
    "register file": ((12, 12), (13, 13), (12, 13)),
    "TCAM": ((14, 14), (15, 15), (14, 15)),
    "mixed": tuple((first, last) for first in range(9, 13) for last in range(13, 16)),
}
CLASS_SHARE = 0.35
# seeds that put the dump flag on one off-line LBIST
DUMP_SHARE = 0.6
QUIESCE_MODES = ("normal", "chatter", "late", "timeout", "drop")
LOCKED_WRITES = (rec.REG_BUDGET, rec.REG_RQ_THRESHOLD, rec.REG_FAULT_IRQ_EN, rec.REG_FAULT_CLASS1,
                 rec.REG_QUIESCE_CFG, rec.REG_CLOCK_CFG, rec.REG_FUSE_CTRL)
IDLE_WRITES = (rec.REG_BUDGET, rec.REG_QUIESCE_CFG, rec.REG_CLOCK_CFG)
CAUSE_NAMES = {
    rec.CAUSE_OVER_BUDGET: "over budget",
    rec.CAUSE_TARGET_TIMED_OUT: "target timed out",
    rec.CAUSE_QUIESCE_TIMEOUT: "quiesce timeout",
    rec.CAUSE_QUIESCE_LOSS: "quiesce loss",
    rec.CAUSE_LOCK_TIMEOUT: "lock timeout",
    rec.CAUSE_LOCK_LOSS: "lock loss",
    rec.CAUSE_CLKSEL_TIMEOUT: "clock-select timeout",
    rec.CAUSE_NONE: "none",
}


# PLL behaviour per request, for the seeds with clock events
LBIST_EVENTS = ("normal", "lose_select", "lose_later", "never", "chatter_short", "chatter_long", "slow_ack", "no_ack")
TRACE_EVENTS = ("normal", "never", "chatter_short", "chatter_long")
EVENT_CAUSES = {
    "lose_select": rec.CAUSE_LOCK_LOSS,
    "lose_later": rec.CAUSE_LOCK_LOSS,
    "never": rec.CAUSE_LOCK_TIMEOUT,
    "chatter_long": rec.CAUSE_LOCK_TIMEOUT,
    "no_ack": rec.CAUSE_CLKSEL_TIMEOUT,
}
EVENT_SOURCES = {
    rec.CAUSE_LOCK_LOSS: rec.FAULT_LOCK_LOSS,
    rec.CAUSE_LOCK_TIMEOUT: rec.FAULT_LOCK_TIMEOUT,
    rec.CAUSE_CLKSEL_TIMEOUT: rec.FAULT_CLKSEL_TIMEOUT,
}
# events that come before any at-speed capture of the request, so every at-speed run of it is caught
BEFORE_CAPTURE = ("lose_select", "never", "chatter_long", "no_ack")
# a run that starts or ends this close to an event may or may not be caught by it
EVENT_MARGIN = 32
# cycles the clock unit may take to answer an event at its ports, synchronizers included
CLOCK_SLACK = 16
LATE_LOSS = (1, 600)


class Epoch:
    """One rise of o_pll_req and what the PLL model did with it. The clock select can rise and
    fall several times within one request, as at-speed LBISTs end and others start."""

    def __init__(self, event, rise):
        self.event = event
        self.rise = rise
        self.fall = None
        self.lock_rise = None
        self.select_rises = []
        self.select_falls = []
        self.ack_rises = []
        self.ack_falls = []
        self.loss = None

    def event_cycle(self):
        """Cycle at the ports of the event that ended the request, None if nothing ended it."""
        if self.event in ("lose_select", "lose_later"):
            return self.loss
        if self.event in ("never", "chatter_long"):
            return self.fall
        if self.event == "no_ack" and self.select_falls:
            return self.select_falls[0]
        return None

    def after(self, cycles, since):
        return next((cycle for cycle in cycles if cycle >= since), None)

    def describe(self):
        return (f"{self.event}: request {self.rise}-{self.fall}, lock {self.lock_rise}, select rises "
                f"{self.select_rises} falls {self.select_falls}, acknowledge rises {self.ack_rises} falls "
                f"{self.ack_falls}, loss {self.loss}")


class EventPll(Pll):
    """PLL whose behaviour is drawn afresh for every request from the pool of the session:
    normal, lock lost right after the clock-select acknowledge or later, no lock, a lock that
    chatters and then holds or never holds, a slow acknowledge and no acknowledge."""

    def __init__(self, bench, rng, lock_timeout, clksel_timeout, opening=()):
        super().__init__(bench)
        self.events = rng
        self.opening = list(opening)
        self.lock_timeout = lock_timeout
        self.clksel_timeout = clksel_timeout
        self.pool = ("normal",)
        self.orders = {}
        self.epochs = []
        self._loss_task = None

    @property
    def epoch(self):
        return self.epochs[-1] if self.epochs else None

    def use(self, pool):
        self.pool = tuple(pool)

    def draw(self):
        """The opening events first, then every event of a pool once, in a shuffled order,
        before any comes again."""
        if self.opening:
            return self.opening.pop(0)
        order = self.orders.setdefault(self.pool, [])
        if not order:
            order += self.pool
            self.events.shuffle(order)
        return order.pop()

    def _set_lock(self, value):
        super()._set_lock(value)
        if value and self.epoch is not None:
            self.epoch.lock_rise = self.bench.cycle

    async def _watch_request(self):
        dut = self.dut
        while True:
            await ValueChange(dut.o_pll_req)
            value = int(dut.o_pll_req.value)
            self.requests.append((self.bench.cycle, value))
            for task in (self._lock_task, self._loss_task):
                if task is not None:
                    task.cancel()
            self._lock_task = self._loss_task = None
            if value:
                self.epochs.append(Epoch(self.draw(), self.bench.cycle))
                self._lock_task = self.bench.start_task(self._acquire())
            else:
                if self.epoch is not None:
                    self.epoch.fall = self.bench.cycle
                if self.lock:
                    self._set_lock(0)

    async def _acquire(self):
        epoch = self.epoch
        rng = self.events
        await self.bench.cycles(rng.randint(*self.lock_delay))
        if epoch.event == "never":
            return
        if epoch.event in ("chatter_short", "chatter_long"):
            # pulses too short to qualify, ending well inside the lock timeout or lasting past it
            short = epoch.event == "chatter_short"
            if short:
                limit = self.lock_timeout - self.lock_delay[1] - rec.LOCK_STABLE_CYCLES - 400
            else:
                limit = self.lock_timeout + 2_000
            spent = 0
            while spent + 608 <= limit or (not short and spent < limit):
                high = rng.randint(20, 600)
                low = rng.randint(1, 8)
                self._set_lock(1)
                await self.bench.cycles(high)
                self._set_lock(0)
                await self.bench.cycles(low)
                spent += high + low
            if not short:
                return
        self._set_lock(1)

    async def _acknowledge(self, value):
        epoch = self.epoch
        event = epoch.event if epoch is not None else "normal"
        rng = self.events
        if value:
            epoch.select_rises.append(self.bench.cycle)
            if event == "no_ack":
                return
            if event == "slow_ack":
                delay = rng.randint(self.clksel_timeout // 2, self.clksel_timeout - 48)
            else:
                delay = rng.randint(*self.select_delay)
        else:
            if epoch is not None:
                epoch.select_falls.append(self.bench.cycle)
            delay = rng.randint(*self.select_delay)
        await self.bench.cycles(delay)
        self.dut.i_clk_sel_ack.value = value
        self.selected = bool(value)
        if epoch is None:
            return
        if not value:
            epoch.ack_falls.append(self.bench.cycle)
            return
        epoch.ack_rises.append(self.bench.cycle)
        if len(epoch.ack_rises) > 1:
            return
        if event == "lose_select":
            await RisingEdge(self.dut.i_clk)
            self._lose(epoch)
        elif event == "lose_later":
            self._loss_task = self.bench.start_task(self._lose_later(epoch))

    async def _lose_later(self, epoch):
        """Drop the lock some time after the first acknowledge, at a moment the select is up
        and acknowledged, so that an at-speed LBIST holds it."""
        await self.bench.cycles(self.events.randint(*LATE_LOSS))
        while not (self.selected and int(self.dut.o_clk_sel_req.value)):
            await RisingEdge(self.dut.i_clk)
        self._lose(epoch)

    def _lose(self, epoch):
        if self.lock:
            epoch.loss = self.bench.cycle
            self._set_lock(0)


class RandomFlash(Flash):
    """Boot flash whose AXI channels pause in random bursts, at rates drawn per seed."""

    def __init__(self, bench, rates):
        super().__init__(bench)
        self.rates = iter(rates)

    def _pauses(self, rate):
        rate = next(self.rates, rate)
        rng = self.bench.rng
        while True:
            if rng.random() < rate:
                for _ in range(rng.randint(1, 12)):
                    yield True
            yield False


class Item:
    def __init__(self, entry, role="normal", session=None):
        self.entry = entry
        self.role = role
        self.session = session


class OnlineSession:
    def __init__(self, target, mode, pool=("normal",)):
        self.target = target
        self.mode = mode
        self.indexes = []
        self.drop = None
        self.threshold = 0
        self.pool = pool


class Plan:
    """A seeded schedule: one off-line session and up to three on-line sessions, with the role
    that decides each entry's record."""

    def __init__(self, seed, bench, profile="base"):
        self.rng = random.Random(seed)
        self.bench = bench
        self.profile = profile
        self.build = rec.REDUCED_BUILD if profile == "reduced" else rec.DEFAULT_BUILD
        # clock events are drawn from a generator of their own, so the base seeds keep their schedules
        self.events = profile != "base"
        clock_rng = random.Random(seed * 7_919 + 3)
        self.clock_rng = clock_rng
        self.at_speed_rate = 0.6 if self.events else 0.25
        # a reduced seed has every at-speed LBIST in its off-line session, where five of the eight clock events
        # abort them, so its first PLL request stays normal and the LBISTs that start with it reach their captures
        self.opening_events = ("normal",) if profile == "reduced" else ()
        self.lock_units = clock_rng.randint(3, 4) if self.events else 0x10
        self.clksel_timeout = clock_rng.randint(200, 600) if self.events else 0x100
        rng = self.rng
        self.budget = rng.randint(6, 24)
        self.debounce = rng.randint(8, 40)
        self.quiesce_units = rng.randint(2, 3)
        policy = sum(rng.choice((0, 0, 1, 2)) << (2 * partition) for partition in range(rec.NUM_PARTITIONS))
        # seed tables and top-up patterns come from a generator of their own, and a reseeded test keeps
        # the pattern count drawn for it as T, so the schedule and its run time stay as they were
        self.seed_rng = random.Random(seed * 4_099 + 7)
        seeds = []
        if self.seed_rng.random() < 0.85:
            seeds = random_seeds(self.seed_rng, self.seed_rng.randint(2, 48))
        self.scenario = DumpScenario(self.build, seeds=seeds, budget=self.budget, reset_policy=policy,
                                     quiesce_debounce=self.debounce, quiesce_timeout=self.quiesce_units,
                                     lock_timeout=self.lock_units, clksel_timeout=self.clksel_timeout)
        self.scenario.fuse_codes = (rng.randrange(32), rng.randrange(128), rng.randrange(16))
        self.scenario.trim_table = [rng.randint(5, 11) for _ in range(rec.TRIM_TABLE_ENTRIES)]
        if not self.build.osc_en:
            self.scenario.trim_table = None
        # capture procedures and transition faults come from a third generator
        self.capture_rng = random.Random(seed * 6_271 + 5)
        # register file and TCAM ranges, their faults and programs come from a fourth
        self.class_rng = random.Random(seed * 5_077 + 11)
        self.scenario.capture_table = self.capture_table()
        self.items = []
        self.partitions = {}
        self.groups = {}
        self.running_groups = set()
        self.sig_next = 0
        self.trim_used = False
        self.measuring = False
        self.online = []
        self.flash_rates = (rng.uniform(0, 0.8), rng.uniform(0, 0.8))

        fresh = list(range(rec.NUM_PARTITIONS))
        rng.shuffle(fresh)
        online_targets = fresh[: rng.randint(1, 2)]
        if not self.build.online_en:
            online_targets = []
        self.fresh = set(online_targets)
        self._offline()
        for target in online_targets:
            self._online_partition(target)
        if rng.random() < 0.6 or self.events:
            if self.build.online_en and self.build.osc_en:
                self._online_clock()
        self._tables()
        self._dump_draw(seed)

    # profiles shared by every entry on a partition or group
    def lbist_profile(self, partition, clean=False, at_speed=True):
        """at_speed=False keeps the partition off the PLL, for entries whose watchdog must expire."""
        if partition not in self.partitions:
            rng = self.rng
            length = rng.randint(4, 12)
            faults = ()
            if not clean and rng.random() < 0.35:
                faults = ((rng.randrange(rec.NUM_CHAINS), rng.randrange(length), rng.randint(0, 1)),)
            fast = rng.random() < self.at_speed_rate and (at_speed or not self.events)
            transitions = ()
            # none where the watchdog must expire first
            if not clean and at_speed and self.capture_rng.random() < 0.4:
                capture_rng = self.capture_rng
                transitions = ((capture_rng.randrange(rec.NUM_CHAINS), capture_rng.randrange(length),
                                capture_rng.random() < 0.5),)
            self.partitions[partition] = {"length": length, "faults": faults, "at_speed": fast,
                                          "transitions": transitions}
        return self.partitions[partition]

    def capture_table(self):
        """A capture table record in most seeds and in every reduced seed, because the reset
        table has no launch-on-shift entry and the reduced build runs only three seeds. Entries
        0 and 1 are launch-on-capture, so that tests which are not at speed have a choice of
        ranges."""
        rng = self.capture_rng
        if rng.random() < 0.2 and self.profile != "reduced":
            return None
        return tuple(rec.CaptureProc(rng.randint(1, 15), entry >= 2 and rng.random() < 0.5)
                     for entry in range(rec.CAPTURE_ENTRIES))

    def capture_range(self, profile, draw):
        """First entry and entry count field of an LBIST, picked by a draw in [0, 1) among the
        ranges its at-speed flag allows."""
        table = self.scenario.procedures
        ranges = [(first, used) for first in range(rec.CAPTURE_ENTRIES) for used in range(1, rec.MAX_CAPTURE_USED + 1)
                  if first + used <= rec.CAPTURE_ENTRIES
                  and (profile["at_speed"] or not any(proc.los for proc in table[first:first + used]))]
        first, used = ranges[int(draw * len(ranges))]
        return first, used - 1

    def mbist_profile(self, group, clean=False, long=False):
        if group not in self.groups:
            rng = self.rng
            if long:
                address_bits, column_bits, first, last = 8, 2, 0, 0
            else:
                address_bits = rng.randint(2, 5)
                column_bits = rng.randint(0, min(2, address_bits))
                first = rng.randint(0, 3)
                last = min(rec.GROUP_MACROS - 1, first + rng.randint(0, 2))
            faults = {}
            if not clean and rng.random() < 0.4:
                for _ in range(rng.randint(1, 3)):
                    cell = march.stuck_at(rng.randrange(1 << address_bits), rng.randrange(rec.MEM_DATA_WIDTH),
                                          rng.randint(0, 1))
                    faults.setdefault(rng.randint(first, last), []).append(cell)
            self.groups[group] = {
                "address_bits": address_bits,
                "column_bits": column_bits,
                "first_macro": first,
                "last_macro": last,
                "latency": rng.randint(1, 3),
                "background": rng.randrange(4),
                "fast_row": rng.random() < 0.5,
                "data_width": rng.choice((rec.MEM_DATA_WIDTH, rec.MEM_DATA_WIDTH, rng.randint(1, rec.MEM_DATA_WIDTH))),
                "faults": faults,
            }
            if not long and self.class_rng.random() < CLASS_SHARE:
                self.class_profile(self.groups[group], clean)
        return self.groups[group]

    def class_profile(self, profile, clean):
        """Moves a group's range onto the register file and TCAM positions, with faults of their
        classes in place of the SRAM cells."""
        rng = self.class_rng
        shape = rng.choice(tuple(CLASS_SHAPES))
        first, last = rng.choice(CLASS_SHAPES[shape])
        profile.update(first_macro=first, last_macro=last, shape=shape)
        profile["address_bits"] = max(profile["address_bits"], 3)
        faults = {}
        if not clean and rng.random() < 0.5:
            for _ in range(rng.randint(1, 2)):
                number = rng.randint(first, last)
                faults.setdefault(number, []).append(self.class_fault(number, profile))
        profile["faults"] = faults

    def class_fault(self, number, profile):
        rng = self.class_rng
        kind = rec.DEFAULT_GROUP_CLASSES[number]
        address_bits, width = profile["address_bits"], profile["data_width"]
        if kind == rec.MACRO_SRAM:
            return march.stuck_at(rng.randrange(1 << address_bits), rng.randrange(width), rng.randint(0, 1))
        if kind == rec.MACRO_REGFILE:
            catalogue = regfile.fault_catalogue(address_bits, profile["column_bits"], width)
        else:
            catalogue = tcam.fault_catalogue(address_bits, width)
        return rng.choice(catalogue[rng.choice(sorted(catalogue))])

    def class_program(self, profile):
        """A program for a class range: the built-in or a one-port program, the program of its
        class, or now and then one with an element that a macro of the range lacks."""
        rng = self.class_rng
        choices = ["builtin", "mats", "march_c"]
        if profile["shape"] == "register file":
            choices.append("two_port")
        elif profile["shape"] == "TCAM":
            choices.append("searches")
        if rng.random() < 0.1:
            choices = ["searches"] if profile["shape"] == "register file" else ["two_port"]
        name = rng.choice(choices)
        return name, {**PROGRAMS, **CLASS_PROGRAMS}[name]

    # entries
    def lbist(self, partition, weight, retry=False, patterns=None, watchdog=None, online=False, clean=False):
        rng = self.rng
        profile = self.lbist_profile(partition, clean)
        length = profile["length"]
        patterns = patterns or rng.randint(3, 14)
        interval_log = rng.choice([k for k in range(5) if length << k >= 8])
        if patterns > 32:
            interval_log = 4
        base = self.sig_next
        self.sig_next += -(-patterns >> interval_log)
        assert self.sig_next <= rec.SIG_DEPTH, "signature RAM overfilled"
        if watchdog is None:
            cycles = (patterns + 1) * length * 4 + patterns * 60 + (3_000 if profile["at_speed"] else 0)
            if profile["at_speed"] and self.events:
                cycles += self.lock_units * rec.WDOG_UNIT_CYCLES + self.clksel_timeout
            watchdog = 2 * cycles // rec.WDOG_UNIT_CYCLES + 2
        seed = rng.getrandbits(64) | 1
        first, count = self.capture_range(profile, rng.random())
        base_seed, seed_count, period_log = self.seed_fields(patterns, length)
        return SeededLbistEntry(partition, seed=seed, patterns=patterns - (seed_count << period_log), length=length,
                                interval_log=interval_log, sig_base=base, capture_first=first, capture_count=count,
                                at_speed=profile["at_speed"], retry=retry, weight=weight, watchdog=watchdog,
                                offline=not online, online=online, faults=profile["faults"],
                                transitions=profile["transitions"], seed_base=base_seed, seed_count=seed_count,
                                seed_period_log=period_log)

    def seed_fields(self, total, length):
        """Seed base, count and patterns-per-seed log of an LBIST with T patterns, all 0 for one
        without top-up patterns. N keeps N L at least 8."""
        rng = self.seed_rng
        table = len(self.scenario.seed_table)
        spare = total - -(-MIN_SEED_SHIFTS // length)
        if not table or spare < 1 or rng.random() < 0.4:
            return 0, 0, 0
        return draw_seed_fields(rng, length, table, spare) or (0, 0, 0)

    def mbist(self, group, weight, retry=False, repair=None, watchdog=None, online=False, clean=False, long=False):
        rng = self.rng
        profile = self.mbist_profile(group, clean, long)
        builtin, elements, start = PROGRAMS[rng.choice(tuple(PROGRAMS))]
        if "shape" in profile:
            _, (builtin, elements, start) = self.class_program(profile)
        if repair is None:
            repair = rng.random() < 0.5
        repair = repair and self.build.repair_en
        if watchdog is None:
            macros = profile["last_macro"] - profile["first_macro"] + 1
            cycles = macros * (10 << profile["address_bits"]) + 64 * macros + (8_000 if repair else 0)
            if "shape" in profile:
                test = march.MarchTest(first_macro=profile["first_macro"], last_macro=profile["last_macro"],
                                       address_bits=profile["address_bits"], data_width=profile["data_width"],
                                       elements=elements, builtin=builtin)
                cycles += sum(count for count, _ in march.operation_counts(test).values())
            watchdog = 2 * cycles // rec.WDOG_UNIT_CYCLES + 4
        fields = {name: value for name, value in profile.items() if name not in ("faults", "shape")}
        return MbistEntry(group, repair=repair, retry=retry, builtin=builtin, elements=elements, program_start=start,
                          weight=weight, watchdog=watchdog, offline=not online, online=online,
                          faults=profile["faults"], **fields)

    def trim(self, weight, retry=False, watchdog=64, online=False, passing=True):
        entry = TrimEntry(target_count=0, window=OSC_WINDOW, reciprocal=683, tolerance=6 if passing else 0,
                          weight=weight, watchdog=watchdog, offline=not online, online=online, retry=retry)
        entry.passing = passing
        self.trim_used = True
        return entry

    def trace(self, weight, retry=False, watchdog=32, online=False, passing=True):
        high = 0xFFFFF if passing else self.rng.randint(10, 200)
        entry = TraceEntry(window=OSC_WINDOW, samples=3, osc_high=high, weight=weight, watchdog=watchdog,
                           offline=not online, online=online, retry=retry)
        entry.passing = passing
        return entry

    def measures_counters(self, indexes):
        """Whether a session has a trim or trace whose counts are checked. A skipped entry never
        runs, and the detail of a run that its watchdog ends is not checked."""
        items = [self.items[index] for index in indexes]
        return any(item.entry.kind in (rec.KIND_TRIM, rec.KIND_TRACE) and item.role == "normal" for item in items)

    def add(self, entry, role="normal", session=None):
        index = self.scenario.add(entry)
        self.items.append(Item(entry, role, session))
        return index

    def _target_free(self, kind, exclude):
        rng = self.rng
        choices = [p for p in range(rec.NUM_PARTITIONS) if p not in exclude and p not in self.fresh]
        if kind == rec.KIND_MBIST:
            choices = [g for g in choices if g not in self.running_groups]
        return rng.choice(choices) if choices else None

    def _offline(self):
        rng = self.rng
        budget = self.budget
        osc_weight = rng.randint(1, budget)
        timeout_kind = rng.choice((None, None, rec.KIND_LBIST, rec.KIND_MBIST, rec.KIND_TRIM, rec.KIND_TRACE))
        if not self.build.osc_en and timeout_kind in (rec.KIND_TRIM, rec.KIND_TRACE):
            timeout_kind = rec.KIND_LBIST
        reserved = set()
        timeout_target = None
        if timeout_kind in (rec.KIND_LBIST, rec.KIND_MBIST):
            timeout_target = self._target_free(rec.KIND_MBIST, reserved)
            reserved.add(timeout_target)
        if rng.random() < 0.5:
            self._pass_over_block(reserved)
        count = rng.randint(7, 12)
        timeout_at = rng.randrange(count) if timeout_kind is not None else None

        for position in range(count):
            if position == timeout_at:
                self._timeout_group(timeout_kind, timeout_target, osc_weight)
                continue
            over = rng.random() < 0.1
            weight = rng.randint(budget + 1, min(255, budget + 40)) if over else rng.randint(1, budget)
            role = "over" if over else "normal"
            kinds = [rec.KIND_LBIST, rec.KIND_MBIST]
            if timeout_kind not in (rec.KIND_TRIM, rec.KIND_TRACE) and self.build.osc_en:
                # with clock events the traces go to the clock session, away from the at-speed LBISTs
                if not self.events:
                    kinds += [rec.KIND_TRACE]
                if not self.trim_used and rng.random() < 0.3:
                    kinds.append(rec.KIND_TRIM)
            kind = rng.choice(kinds)
            if kind == rec.KIND_LBIST:
                partition = self._target_free(rec.KIND_LBIST, reserved)
                self.add(self.lbist(partition, weight, retry=rng.random() < 0.5), role)
            elif kind == rec.KIND_MBIST:
                group = self._target_free(rec.KIND_MBIST, reserved)
                if group is None:
                    continue
                if not over:
                    self.running_groups.add(group)
                self.add(self.mbist(group, weight, retry=rng.random() < 0.5), role)
            elif kind == rec.KIND_TRIM:
                weight = weight if over else osc_weight
                self.add(self.trim(weight, retry=rng.random() < 0.5, passing=rng.random() < 0.6), role)
            else:
                weight = weight if over else osc_weight
                self.add(self.trace(weight, retry=rng.random() < 0.5, passing=rng.random() < 0.7), role)

    def _pass_over_block(self, reserved):
        """A long LBIST, then an entry that needs the whole budget, then five short ones, so that
        younger entries pass the waiting one until the limit of four stops them."""
        rng = self.rng
        budget = self.budget
        partition = self._target_free(rec.KIND_LBIST, reserved)
        reserved.add(partition)
        length = self.lbist_profile(partition)["length"]
        self.add(self.lbist(partition, rng.randint(1, budget - 4), patterns=-(-3_000 // (4 * length))))
        heavy = self._target_free(rec.KIND_LBIST, reserved)
        reserved.add(heavy)
        self.add(self.lbist(heavy, budget))
        for _ in range(5):
            group = self._target_free(rec.KIND_MBIST, reserved)
            if group is not None and rng.random() < 0.5:
                self.running_groups.add(group)
                self.add(self.mbist(group, 1))
            else:
                target = self._target_free(rec.KIND_LBIST, reserved)
                self.add(self.lbist(target, 1))
                group = target
            reserved.add(group)

    def _timeout_group(self, kind, target, osc_weight):
        """An entry whose watchdog expires on every run, followed by entries on the same target,
        with the same weight, which must then be skipped."""
        rng = self.rng
        weight = osc_weight if kind in (rec.KIND_TRIM, rec.KIND_TRACE) else rng.randint(1, self.budget)
        retry = rng.random() < 0.5
        followers = rng.randint(1, 2)
        if kind == rec.KIND_LBIST:
            # with clock events the partition is also kept free of faults, which could end the run before its watchdog
            length = self.lbist_profile(target, clean=self.events, at_speed=False)["length"]
            patterns = -(-2_400 // (4 * length))
            self.add(self.lbist(target, weight, retry=retry, patterns=patterns, watchdog=1), "timeout")
            for _ in range(followers):
                self.add(self.lbist(target, weight), "follower")
        elif kind == rec.KIND_MBIST:
            self.running_groups.add(target)
            self.add(self.mbist(target, weight, retry=retry, repair=self.build.repair_en, watchdog=1, clean=True,
                                long=True), "timeout")
            for _ in range(followers):
                self.add(self.mbist(target, weight), "follower")
        elif kind == rec.KIND_TRIM:
            self.add(self.trim(weight, retry=retry, watchdog=1), "timeout")
            self.add(self.trace(weight), "follower")
        else:
            self.add(self.trace(weight, retry=retry, watchdog=1), "timeout")
            for _ in range(followers):
                self.add(self.trace(weight), "follower")

    def _online_partition(self, target):
        rng = self.rng
        mode = rng.choice(QUIESCE_MODES)
        # a quiesce loss and a clock event never meet in one run
        pool = LBIST_EVENTS if self.events and mode != "drop" else ("normal",)
        session = OnlineSession(target, mode, pool)
        clean = mode in ("drop", "timeout")
        kinds = rng.choice(((rec.KIND_LBIST,), (rec.KIND_MBIST,), (rec.KIND_LBIST, rec.KIND_MBIST),
                            (rec.KIND_MBIST, rec.KIND_LBIST)))
        planned = []
        for kind in kinds:
            weight = rng.randint(1, self.budget)
            if kind == rec.KIND_LBIST:
                entry = self.lbist(target, weight, retry=rng.random() < 0.5, online=True, clean=clean)
            else:
                self.running_groups.add(target)
                entry = self.mbist(target, weight, retry=rng.random() < 0.5, repair=True if clean else None,
                                   online=True, clean=clean)
            planned.append((entry, "normal"))
        if rng.random() < 0.4:
            weight = rng.randint(self.budget + 1, min(255, self.budget + 40))
            planned.insert(rng.randint(0, len(planned)), (self.lbist(target, weight, online=True, clean=clean), "over"))
        session.indexes = [self.add(entry, role, session) for entry, role in planned]
        if mode == "drop":
            runnable = [index for index in session.indexes if self.items[index].role == "normal"]
            session.drop = rng.choice(runnable)
            entry = self.items[session.drop].entry
            if entry.kind == rec.KIND_LBIST:
                session.threshold = rng.randint(2, (entry.total_patterns + 1) * entry.length // 2)
            else:
                session.threshold = rng.randint(1, 1 << entry.address_bits)
        self.online.append(session)

    def _online_clock(self):
        rng = self.rng
        session = OnlineSession(rec.ONLINE_TARGET_CLOCK, "clock", TRACE_EVENTS if self.events else ("normal",))
        weight = rng.randint(1, self.budget)
        count, passing = (rng.randint(2, 3), 0.85) if self.events else (rng.randint(1, 2), 0.6)
        choices = [self.trace(weight, retry=rng.random() < 0.5, online=True, passing=rng.random() < passing)
                   for _ in range(count)]
        if not self.trim_used:
            choices.insert(rng.randint(0, len(choices)), self.trim(weight, online=True, passing=rng.random() < 0.7))
        for entry in choices:
            session.indexes.append(self.add(entry, "normal", session))
        self.online.append(session)

    def _tables(self):
        rng = self.rng
        scenario = self.scenario
        for partition in rng.sample(sorted(self.partitions), min(2, len(self.partitions))):
            scenario.xmasks[partition] = rng.getrandbits(rec.NUM_CHAINS) & rng.getrandbits(rec.NUM_CHAINS)
        for index in rng.sample(range(rec.RANGE_ENTRIES), rng.randint(0, 3)):
            first = rng.randint(0, 8)
            scenario.ranges[index] = rec.pack_range(first=first, last=first + rng.randint(0, 6),
                                                    chain=rng.randrange(rec.NUM_CHAINS),
                                                    partition=rng.randrange(rec.NUM_PARTITIONS))
        words = []
        for group in sorted(self.running_groups):
            profile = self.groups[group]
            if rng.random() < 0.3:
                macro = group * rec.GROUP_MACROS + rng.randint(profile["first_macro"], profile["last_macro"])
                rows = 1 << (profile["address_bits"] - profile["column_bits"])
                words.append(image.fuse_word(macro, rows=[rng.randrange(rows)], columns=[rng.randrange(144)]))
        if rng.random() < 0.2:
            words.append(image.corrupt_fuse_crc(image.fuse_word(rng.randrange(256), rows=[1])))
        rng.shuffle(words)
        scenario.fuse_words = words if self.build.repair_en else []

    def _dump_draw(self, seed):
        """The dump flag on one off-line LBIST, mostly a failing one, with a dump buffer record and
        pauses on the write channels. The draws come from a generator of their own, so the
        schedules stay as they were. With clock events only a test off the PLL dumps, because an
        event can abort an at-speed run, and one dump per seed is never refused as busy. The dump
        of a test whose verdict depends on the chain content it starts from is predicted here
        from the partition's own state, and again after the session from the carried content."""
        self.dumps = {}
        self.dump_unit = None
        self.write_pauses = (0.0, 0.0, 0.0)
        rng = random.Random(seed * 3_571 + 13)
        if rng.random() >= DUMP_SHARE:
            return
        candidates = [index for index, item in enumerate(self.items)
                      if item.role == "normal" and item.session is None and item.entry.kind == rec.KIND_LBIST
                      and not (self.events and item.entry.at_speed)]
        if not candidates:
            return
        failing = [index for index in candidates if self.items[index].entry.outcome(self.scenario)[0] != rec.DONE_PASS]
        index = rng.choice(failing if failing and rng.random() < 0.85 else candidates)
        values = {name: getattr(self.items[index].entry, name) for name in SeededLbistEntry.__dataclass_fields__}
        entry = DumpEntry(**{**values, "retry": True}, dump=True)
        self.items[index].entry = entry
        self.scenario.entries[index] = entry
        # small buffers clip the region, and small limits cut the interval
        blocks = rng.randint(2, 6) if rng.random() < 0.3 else rng.randint(8, 64)
        limit = rng.randint(1, 1 << entry.interval_log) if rng.random() < 0.3 else rec.MAX_DUMP_LIMIT
        self.scenario.dump_buffer = {
            "base": rec.DUMP_ALIGN * rng.randrange(1 << 22),
            "size": rec.DUMP_ALIGN * blocks,
            "limit": limit,
            "timeout": rng.choice((rec.DUMP_TIMEOUT_RESET, 0xFFFF)),
        }
        # the trim targets are chosen later, so the configuration is the record's, not a boot of the image
        self.dump_unit = dump.DumpUnit(dict(self.scenario.dump_buffer))
        self.dumps[index] = dump_check.predict(index, entry, self.scenario, self.dump_unit)
        self.write_pauses = tuple(rng.uniform(0, 0.3) for _ in range(3))

    def carries(self, entry):
        """Whether an LBIST's verdict depends on what earlier runs left in its partition's chains."""
        return entry.kind == rec.KIND_LBIST and lbist.launch_depends(entry.partition_model(),
                                                                        entry.test(self.scenario))

    def choose_trim_targets(self):
        """Move each trim target until the model's outcome does not hinge on a single count. A
        failing trim aims outside the oscillator's range, so its fine code ends clamped."""
        osc = self.bench.osc
        scenario = self.scenario
        for item in self.items:
            entry = item.entry
            if entry.kind != rec.KIND_TRIM:
                continue
            for _ in range(400):
                if entry.passing:
                    entry.target_count = self.rng.randint(700, 1600)
                else:
                    entry.target_count = self.rng.choice((self.rng.randint(20, 150), self.rng.randint(2_500, 4_000)))
                result = entry.prediction(osc, scenario.trim_table, scenario.fuse_codes[2])
                if result.passed == entry.passing and entry.robust(osc, scenario.trim_table, scenario.fuse_codes[2]):
                    break
            else:
                raise AssertionError(f"no robust trim target for a {'passing' if entry.passing else 'failing'} trim")


class Prediction:
    """Expected records of one session, with loose checks for the oscillator details."""

    def __init__(self, plan, codes):
        self.plan = plan
        self.codes = codes
        self.expected = {}
        self.checks = {}
        # PLL requests of the session in order, one per passing trace
        self.trace_epochs = None
        self.fates = Counter()
        self.carried_launches = Counter()
        # (partition, model's activity, activity at the ports) of each carried entry's runs
        self.activity = {}

    def session(self, indexes, online, dropped=None, quiesce_timeout=False):
        """An over-budget entry of an on-line session is skipped for its weight before the window
        opens, so neither a quiesce timeout nor a loss reaches it."""
        after_drop = False
        for index in indexes:
            item = self.plan.items[index]
            role = item.role
            if role == "over":
                pass
            elif quiesce_timeout:
                role = "quiesce timeout"
            elif after_drop:
                role = "after drop"
            elif index == dropped:
                role = "dropped"
                after_drop = True
            self.expected[index] = self.record(index, item.entry, role, int(online))

    def record(self, index, entry, role, online):
        kind = entry.kind
        target = entry.target if kind in (rec.KIND_LBIST, rec.KIND_MBIST) else 0
        skips = {"over": rec.CAUSE_OVER_BUDGET, "follower": rec.CAUSE_TARGET_TIMED_OUT,
                 "quiesce timeout": rec.CAUSE_QUIESCE_TIMEOUT, "after drop": rec.CAUSE_QUIESCE_LOSS}
        if role in skips:
            return rec.ResultRecord(index, kind, target, rec.STATUS_SKIPPED, 0, skips[role], online, 0)
        if role == "dropped":
            return rec.ResultRecord(index, kind, target, rec.STATUS_FAIL, 1, rec.CAUSE_QUIESCE_LOSS, online, 0)
        if role == "timeout":
            runs = 2 if entry.retry else 1
            if kind in (rec.KIND_TRIM, rec.KIND_TRACE):
                # the detail of an aborted oscillator run is not specified
                self.checks[index] = (("detail",), lambda record: [])
                self.codes = self.plan.scenario.fuse_codes if kind == rec.KIND_TRIM else self.codes
            return rec.ResultRecord(index, kind, target, rec.STATUS_TIMEOUT, runs, rec.CAUSE_WATCHDOG, online, 0)

        scenario = self.plan.scenario
        if kind == rec.KIND_LBIST and self.plan.carries(entry):
            expected = self.carried(index, entry)
        elif kind == rec.KIND_LBIST and index in self.plan.dumps:
            expected = self.plan.dumps[index].record
        elif kind == rec.KIND_LBIST:
            expected = entry.expect(index, scenario)
        elif kind == rec.KIND_MBIST:
            expected = entry.expect(index, scenario, scenario.build)
        elif kind == rec.KIND_TRIM:
            expected = self.trim(index, entry)
        else:
            expected = self.trace(index, entry)
        return replace(expected, online=online)

    def carried(self, index, entry):
        """Record of an LBIST whose first launch-on-shift pattern sees the chain content that the
        earlier runs on its partition left. The model replays every earlier run from the
        partition's state at configuration, each to the strobes and captures it gave at the
        ports, and a retry starts from what run 1 left the same way. A dumping test replaces
        the dump that the draw predicted from the partition's own state. The activity of the
        entry's own runs is kept for activity_problems, which checks it once the record is
        read."""
        scenario = self.plan.scenario
        test = entry.test(scenario)
        signatures = entry.signatures(scenario)
        runs = self.plan.bench.scan.run_activity(entry.partition)
        own = [position for position, (number, _, _) in enumerate(runs) if number == index]
        model = entry.partition_model()
        for number, strobes, captures in runs[: own[0] if own else len(runs)]:
            lbist.replay_run(model, self.plan.items[number].entry.test(scenario), strobes, captures)
        if index in self.plan.dumps:
            return self.carried_dump(index, entry, model, runs[own[0]][1:] if own else None,
                                     [runs[position][1:] for position in own])
        first = lbist.run_lbist(model.copy(), test, expected=signatures)
        run = first
        predicted = [port_activity(test, first)]
        if not first.passed and entry.retry:
            if own:
                _, strobes, captures = runs[own[0]]
                lbist.replay_run(model, test, strobes, captures)
            else:
                lbist.run_lbist(model, test, expected=signatures)
            run = lbist.run_lbist(model, test, expected=signatures)
            predicted.append(port_activity(test, run))
        self.activity[index] = (entry.partition, predicted, [runs[position][1:] for position in own])
        done = {True: rec.DONE_PASS, False: rec.DONE_FAIL}
        status, runs_done = record_status(done[first.passed], entry.retry, done[run.passed])
        cause = rec.CAUSE_NONE if run.passed else rec.CAUSE_MISMATCH
        record = rec.ResultRecord(index, rec.KIND_LBIST, entry.partition, status, runs_done, cause, 0, run.detail())
        self.carried_launches["predicted"] += 1
        self.carried_launches["not as from the partition's own state"] += record != entry.expect(index, scenario)
        return record

    def carried_dump(self, index, entry, start, first_activity, seen):
        """Record and dump of a carried dumping test from the partition model its run 1 starts
        from. The dump unit is made afresh, because the seed's one dump was already predicted
        in it from the partition's own state."""
        scenario = self.plan.scenario
        own = self.plan.dumps[index]
        test = entry.test(scenario)
        first, second = entry.runs(scenario, start, first_activity)
        predicted = [port_activity(test, first)] + ([] if first.passed else [port_activity(test, second)])
        self.activity[index] = (entry.partition, predicted, seen)
        self.plan.dump_unit = dump.DumpUnit(dict(scenario.dump_buffer))
        item = dump_check.predict(index, entry, scenario, self.plan.dump_unit, start=start,
                                  first_activity=first_activity)
        self.plan.dumps[index] = item
        self.carried_launches["predicted"] += 1
        self.carried_launches["not as from the partition's own state"] += item.record != own.record
        self.carried_launches["dumps"] += 1
        return item.record

    def activity_problems(self, records):
        """Strobes and capture requests at the ports of each run of a carried entry whose record
        shows that its verdicts ended it, against the model's runs. The activity of an aborted
        run depends on the cycle of the abort, so it is only replayed."""
        problems = []
        for record in records:
            if record.entry not in self.activity:
                continue
            partition, predicted, seen = self.activity.pop(record.entry)
            verdict = record.status in (rec.STATUS_PASS, rec.STATUS_RETRIED) or \
                (record.status == rec.STATUS_FAIL and record.cause == rec.CAUSE_MISMATCH)
            if not verdict:
                continue
            self.carried_launches["activity checked"] += 1
            if seen != predicted:
                problems.append(f"entry {record.entry}: (strobes, capture requests) of its runs on partition "
                                f"{partition} {seen}, the model's runs give {predicted}")
        return problems

    def trim(self, index, entry):
        scenario = self.plan.scenario
        result = entry.prediction(self.plan.bench.osc, scenario.trim_table, scenario.fuse_codes[2])
        status, runs = record_status(result.status(), entry.retry, result.status())
        wanted = (result.coarse, result.fine, result.temp, result.windows)

        def check(record):
            detail = record.detail_fields()
            problems = []
            seen = (detail["coarse"], detail["fine"], detail["temp"], detail["windows"])
            if seen != wanted:
                problems.append(f"trim codes and windows {seen}, model {wanted}")
            if abs(detail["count"] - result.median) > 2:
                problems.append(f"final median {detail['count']}, model {result.median}")
            if record.detail >> 44:
                problems.append("detail bits above the window count are set")
            return problems

        self.checks[index] = (("detail",), check)
        self.codes = (result.coarse, result.fine, result.temp) if result.passed else scenario.fuse_codes
        return rec.ResultRecord(index, rec.KIND_TRIM, 0, status, runs, result.cause, 0, result.detail())

    def trace(self, index, entry):
        codes = tuple(self.codes)
        epoch = next(self.trace_epochs, None) if entry.passing and self.trace_epochs is not None else None
        if epoch is not None and epoch.event in ("never", "chatter_long"):
            return self.trace_lock_timeout(index, entry, codes)
        if entry.passing:
            self.checks[index] = entry.check(codes, PLL_OBS_PERIOD_PS)
            return entry.expect(index, codes, PLL_OBS_PERIOD_PS)

        def check(record):
            detail = record.detail_fields()
            seen = (detail["coarse"], detail["fine"], detail["temp"])
            return [] if seen == codes else [f"trace codes {seen}, in use {codes}"]

        # which filtered count a failing trace reports depends on the filter start, which is not specified
        self.checks[index] = (("detail",), check)
        runs = 2 if entry.retry else 1
        return rec.ResultRecord(index, rec.KIND_TRACE, 0, rec.STATUS_FAIL, runs, rec.CAUSE_LIMIT, 0, 0)


    def trace_lock_timeout(self, index, entry, codes):
        """A trace whose PLL never qualifies: skipped after its oscillator windows, with the
        filtered oscillator count. The trim outputs keep the codes in use."""
        count = self.plan.bench.osc.expected_count(*codes)
        self.checks[index] = osc_detail_check(count, "filtered count", "oscillator clock", (*codes, entry.samples))
        return rec.ResultRecord(index, rec.KIND_TRACE, 0, rec.STATUS_SKIPPED, 1, rec.CAUSE_LOCK_TIMEOUT, 0, 0)


class PortRun:
    """An LBIST run at the ports: its first shift, and its last shift or capture request
    before the next run of the partition."""

    def __init__(self, partition, start, last):
        self.partition = partition
        self.start = start
        self.last = last


def port_runs(bench, since):
    """PortRuns of every LBIST entry since a cycle, in order."""
    by_partition = {}
    for run in bench.monitors.runs:
        if run.kind == rec.KIND_LBIST and run.start >= since:
            by_partition.setdefault(run.target, []).append(run)
    result = {}
    for partition, runs in by_partition.items():
        activity = sorted(bench.scan.shift_cycles[partition] + bench.scan.captures[partition])
        for position, run in enumerate(runs):
            following = runs[position + 1].start if position + 1 < len(runs) else None
            inside = [cycle for cycle in activity if cycle >= run.start and (following is None or cycle < following)]
            result.setdefault(run.entry, []).append(PortRun(partition, run.start, max(inside, default=run.start)))
    return result


def run_fate(run, epochs):
    """Whether a port-level LBIST run was caught by a clock event: "normal", "aborted" or
    "either" near the event, with the cause."""
    # the request up at the start, or the next one when the start waited for the request
    epoch = next((candidate for candidate in epochs if candidate.fall is None or candidate.fall >= run.start), None)
    if epoch is None or epoch.event_cycle() is None:
        return "normal", None
    event = epoch.event_cycle()
    cause = EVENT_CAUSES[epoch.event]
    if run.start > event + EVENT_MARGIN:
        return "normal", None
    if run.start >= event - EVENT_MARGIN:
        return "either", cause
    if epoch.event in BEFORE_CAPTURE:
        return "aborted", cause
    # a run ends within a few cycles of its last shift, and shifts or captures every 40 cycles while it runs
    if run.last < event - 2 * EVENT_MARGIN:
        return "normal", None
    if run.last <= event + EVENT_MARGIN:
        return "either", cause
    return "aborted", cause


def at_speed_outcomes(index, entry, normal, runs, epochs, online):
    """Records an at-speed LBIST may end with, given its runs at the ports and the PLL requests."""

    def aborted(number, cause):
        status, _ = sched.ABORTS[cause]
        return rec.ResultRecord(index, rec.KIND_LBIST, entry.partition, status, number, cause, online, 0)

    if not runs:
        # a run ended before its first shift leaves nothing at the ports
        causes = {EVENT_CAUSES[epoch.event] for epoch in epochs if epoch.event_cycle() is not None}
        return [normal] + [aborted(1, cause) for cause in sorted(causes)]
    options = []
    fate, cause = run_fate(runs[0], epochs)
    if fate != "normal":
        options.append(aborted(1, cause))
    if fate != "aborted":
        if normal.runs == 1:
            options.append(normal)
        else:
            fate, cause = run_fate(runs[1], epochs) if len(runs) > 1 else ("normal", None)
            if fate != "normal":
                options.append(aborted(2, cause))
            if fate != "aborted":
                options.append(normal)
    return options


def any_of(options):
    def check(record):
        if record in options:
            return []
        return [f"record {record.describe()} is none of {[option.describe() for option in options]}"]

    return FIELDS, check


def clock_events(prediction, plan, bench, indexes, since):
    """Adjust the at-speed LBIST records of a session to the PLL requests seen since a cycle,
    and return the fault sources the events must and may raise."""
    epochs = [epoch for epoch in bench.pll.epochs if epoch.rise >= since]
    runs = port_runs(bench, since)
    for index in indexes:
        item = plan.items[index]
        entry = item.entry
        normal = prediction.expected[index]
        if entry.kind != rec.KIND_LBIST or not entry.at_speed:
            continue
        if normal.runs == 0 or normal.status == rec.STATUS_TIMEOUT:
            continue
        options = at_speed_outcomes(index, entry, normal, runs.get(index, []), epochs, normal.online)
        prediction.fates["unaffected" if options == [normal] else "either" if len(options) > 1 else "caught"] += 1
        if options != [normal]:
            prediction.expected[index] = options[0]
            prediction.checks[index] = any_of(options)
            log.info("entry %d may end as %s", index, [option.describe() for option in options])

    must = may = 0
    for epoch in epochs:
        event = epoch.event_cycle()
        if event is None:
            continue
        source = 1 << EVENT_SOURCES[EVENT_CAUSES[epoch.event]]
        # a late loss next to the release of the select may come after the last requester let go
        release = epoch.after(epoch.select_falls, event)
        if epoch.event == "lose_later" and release is not None and release <= event + EVENT_MARGIN:
            may |= source
        else:
            must |= source
    return must, may


def epoch_problems(bench, plan, since):
    """Port order of every PLL request since a cycle: the lock timeout, the clock-select
    timeout and the restore handshake after a loss, and no at-speed capture without the
    acknowledge or after the lock was lost."""
    problems = []
    lock_cycles = plan.lock_units * rec.WDOG_UNIT_CYCLES
    epochs = [epoch for epoch in bench.pll.epochs if epoch.rise >= since]
    acknowledged = []
    for epoch in epochs:
        name = f"PLL request at {epoch.rise} ({epoch.describe()})"
        if epoch.fall is None:
            problems.append(f"{name}: still up after the session")
            continue
        acknowledged += list(zip(epoch.ack_rises, epoch.ack_falls + [epoch.fall] * len(epoch.ack_rises)))
        if epoch.select_rises and (epoch.lock_rise is None
                                   or epoch.select_rises[0] < epoch.lock_rise + rec.LOCK_STABLE_CYCLES):
            problems.append(f"{name}: clock select before the lock qualified")
        if epoch.event in ("never", "chatter_long"):
            if not lock_cycles <= epoch.fall - epoch.rise <= lock_cycles + CLOCK_SLACK:
                problems.append(f"{name}: up for {epoch.fall - epoch.rise} cycles, lock timeout {lock_cycles}")
        if epoch.event == "no_ack" and epoch.select_rises:
            waited = epoch.select_falls[0] - epoch.select_rises[0] if epoch.select_falls else None
            if waited is None or not plan.clksel_timeout <= waited <= plan.clksel_timeout + CLOCK_SLACK:
                problems.append(f"{name}: clock select not dropped at the clock-select timeout {plan.clksel_timeout}")
            elif not epoch.select_falls[0] < epoch.fall <= epoch.select_falls[0] + CLOCK_SLACK:
                problems.append(f"{name}: PLL request not dropped after the clock-select timeout")
        if epoch.loss is not None:
            if epoch.after(epoch.select_rises, epoch.loss) is not None:
                problems.append(f"{name}: clock select raised again after the lock loss")
            release = epoch.after(epoch.select_falls, epoch.loss)
            if release is not None and release > epoch.loss + 2:
                # a loss with the select up: select falls, acknowledge falls, then the request
                low = epoch.after(epoch.ack_falls, release)
                if release > epoch.loss + CLOCK_SLACK:
                    problems.append(f"{name}: clock select dropped {release - epoch.loss} cycles after the loss")
                if low is None or not low + 2 <= epoch.fall <= low + CLOCK_SLACK:
                    problems.append(f"{name}: PLL request not dropped after the acknowledge fell")
    # an at-speed LBIST starts with the PLL request up, so none starts while the request is held low after an event
    for runs in port_runs(bench, since).values():
        for run in runs:
            if bench.scan.at_speed[run.partition] and not any(
                    epoch.rise <= run.start and (epoch.fall is None or run.start <= epoch.fall) for epoch in epochs):
                problems.append(f"partition {run.partition}: at-speed LBIST started at {run.start} without the PLL "
                                "request")
    for partition in range(rec.NUM_PARTITIONS):
        if not bench.scan.at_speed[partition]:
            continue
        for cycle in bench.scan.captures[partition]:
            if cycle < since:
                continue
            if not any(rise < cycle <= fall for rise, fall in acknowledged):
                problems.append(f"partition {partition}: at-speed capture at {cycle} without the acknowledge")
            lost = [epoch.loss for epoch in epochs if epoch.loss is not None and epoch.rise <= cycle <= epoch.fall]
            if lost and cycle > lost[0] + 8:
                problems.append(f"partition {partition}: at-speed capture at {cycle} after the lock loss at {lost[0]}")
    return problems


class Traffic:
    """Register traffic while a session runs: status and queue reads, writes while locked, broken
    key sequences, writes to the idle registers and, in on-line sessions, pops."""

    def __init__(self, bench, rng):
        self.bench = bench
        self.apb = bench.apb
        self.rng = rng
        self.locked = False
        self.key_fault = False
        self.problems = []
        self.actions = Counter()

    def expect(self, condition, message):
        if not condition:
            self.problems.append(f"cycle {self.bench.cycle}: {message}")

    async def lock(self):
        if not self.locked:
            await self.apb.lock()
            self.locked = True

    async def unlock(self):
        if self.locked:
            await self.apb.unlock()
            self.locked = False

    async def run(self, pops):
        """Traffic until the session is idle; returns the records popped meanwhile."""
        records = []
        started = self.bench.cycle
        actions = [self.reads, self.locked_write, self.broken_key, self.wrong_key, self.idle_write]
        while await self.apb.session_state() != rec.SESSION_IDLE:
            if self.bench.cycle - started > SESSION_LIMIT:
                raise AssertionError(f"session not idle within {SESSION_LIMIT} cycles")
            if pops and self.rng.random() < 0.3:
                await self.unlock()
                record = await self.apb.pop()
                if record is not None:
                    records.append(record)
                    self.actions["pop"] += 1
            else:
                action = self.rng.choice(actions)
                self.actions[action.__name__] += 1
                await action()
            await self.bench.cycles(self.rng.randint(20, 400))
        await self.unlock()
        return records

    async def reads(self):
        addresses = [rec.REG_RQ_STATUS, rec.REG_SESSION_STATUS, rec.REG_FAULT_STATUS, rec.REG_BOOT_STATUS,
                     rec.REG_RQ_DATA0, rec.REG_RQ_DATA1, rec.REG_RQ_DATA2, rec.REG_RQ_DATA3, rec.REG_ID]
        for address in self.rng.sample(addresses, self.rng.randint(1, 4)):
            value = await self.apb.read(address)
            if address == rec.REG_ID:
                self.expect(value == rec.ID_VALUE, f"ID reads {value:#x}")

    async def locked_write(self):
        await self.lock()
        address = self.rng.choice(LOCKED_WRITES)
        before = await self.apb.read(address)
        await self.apb.write(address, before ^ self.rng.getrandbits(12), error=True)
        after = await self.apb.read(address)
        self.expect(after == before, f"register {address:#x} changed from {before:#x} to {after:#x} while locked")

    async def broken_key(self):
        await self.lock()
        await self.apb.write(rec.REG_KEY, rec.KEY_FIRST)
        if self.rng.random() < 0.5:
            address = self.rng.choice(LOCKED_WRITES)
            await self.apb.write(address, self.rng.getrandbits(32), error=True)
        else:
            await self.apb.write(rec.REG_KEY, self.rng.getrandbits(32) | 1)
        await self.apb.write(rec.REG_KEY, rec.KEY_SECOND)
        self.key_fault = True
        self.expect(await self.apb.read(rec.REG_LOCK) == 1, "a broken key sequence unlocked the block")

    async def wrong_key(self):
        await self.apb.write(rec.REG_KEY, rec.KEY_SECOND)
        self.key_fault = True
        self.expect(await self.apb.read(rec.REG_LOCK) == int(self.locked), "a wrong first key changed the lock")

    async def idle_write(self):
        """Write an idle register with its own value while unlocked. A write made while the
        session state reads busy before and after must return PSLVERR."""
        await self.unlock()
        address = self.rng.choice(IDLE_WRITES)
        value = await self.apb.read(address)
        before = await self.apb.session_state()
        count = len(self.apb.transfers)
        await self.apb.raw_write(address, value)
        await self.bench.until(lambda: len(self.apb.transfers) > count, 8, "idle register write")
        transfer = self.apb.transfers[count]
        after = await self.apb.session_state()
        if before != rec.SESSION_IDLE and after != rec.SESSION_IDLE:
            self.expect(transfer.error == 1, f"write of {address:#x} returned OKAY while a session ran")


def cover_points(plan, bench, records, modes):
    statuses = Counter(f"{rec.KIND_NAMES[r.kind]} {rec.STATUS_NAMES[r.status]}" for r in records)
    skips = Counter(CAUSE_NAMES.get(r.cause, str(r.cause)) for r in records if r.status == rec.STATUS_SKIPPED)
    retries = sum(1 for r in records if r.runs == 2)

    # first run of each entry seen at the ports, by session
    sessions = {}
    for index, item in enumerate(plan.items):
        sessions[index] = id(item.session)
    first = {}
    for run in bench.monitors.runs:
        if run.entry is not None and run.entry not in first:
            first[run.entry] = run
    weights = {index: item.entry.weight for index, item in enumerate(plan.items)}

    budget_limited = 0
    for index, run in first.items():
        for other in bench.monitors.runs:
            if other.entry in (None, index) or other.target == run.target:
                continue
            if other.end <= run.start <= other.end + 64 and weights[index] + weights[other.entry] > plan.budget:
                budget_limited += 1
                break

    passed_over = 0
    for index, run in first.items():
        younger = [other for other, seen in first.items()
                   if other > index and sessions[other] == sessions[index] and seen.start < run.start]
        if len(younger) >= 4:
            passed_over += 1
    procedures = Counter(f"{'launch-on-shift' if los else 'launch-on-capture'} {mask:04b}"
                         for procs in bench.scan.capture_procs for mask, los in procs)
    transitions = Counter(rec.STATUS_NAMES[r.status] for r in records
                          if r.kind == rec.KIND_LBIST and plan.items[r.entry].entry.transitions)
    reseeded = Counter(rec.STATUS_NAMES[r.status] for r in records
                       if r.kind == rec.KIND_LBIST and plan.items[r.entry].entry.seed_count)
    classes = Counter()
    for r in records:
        if r.kind == rec.KIND_MBIST and r.runs:
            profile = plan.groups[r.target]
            faulty = "faulty" if profile["faults"] else "fault-free"
            cause = " cause 16" if r.cause == rec.CAUSE_CLASS_ELEMENT else ""
            classes[f"{profile.get('shape', 'SRAM')} {faulty} {rec.STATUS_NAMES[r.status]}{cause}"] += 1
    return {
        "MBIST records by range": dict(sorted(classes.items())),
        "capture requests": dict(sorted(procedures.items())),
        "records of LBISTs with a transition fault": dict(sorted(transitions.items())),
        "records of reseeded LBISTs": dict(sorted(reseeded.items())),
        "seed table": len(plan.scenario.seed_table),
        "statuses": dict(sorted(statuses.items())),
        "skip causes": dict(sorted(skips.items())),
        "retries": retries,
        "budget-limited starts": budget_limited,
        "pass-over limit reached": passed_over,
        "quiesce modes": dict(sorted(Counter(modes).items())),
        "highest running weight": bench.monitors.highest,
        "budget": plan.budget,
    }


async def dump_problems(bench, plan):
    """The dump of the off-line session, region, bursts and registers, against the model, and
    its words against the scan-out words of the dumping run; a seed without a dump writes
    nothing."""
    slave = bench.axi_write
    expected = list(plan.dumps.values())
    if not expected:
        return [f"{len(slave.bursts)} write bursts without a dump"] if slave.bursts else []
    problems = []
    for item in expected:
        problems += dump_check.memory_problems(bench, item)
        problems += dump_check.port_word_problems(bench, item, plan.scenario)
        problems += dump_check.burst_problems(bench, item)
    wanted = sum(len(item.plan.bursts()) for item in expected if item.plan is not None)
    if len(slave.bursts) != wanted:
        problems.append(f"{len(slave.bursts)} write bursts, the model gives {wanted}")
    problems += dump_check.walk_problems(bench, plan.dump_unit, expected)
    problems += await dump_check.register_problems(bench, plan.dump_unit)
    return problems


async def state_problems(bench, codes):
    """Trim codes in use and partition ports once a session is idle."""
    dut = bench.dut
    problems = []
    pins = (dut.o_trim_coarse.value.to_unsigned(), dut.o_trim_fine.value.to_unsigned(),
            dut.o_trim_temp.value.to_unsigned())
    if pins != tuple(codes):
        problems.append(f"trim outputs {pins}, codes in use {tuple(codes)}")
    value = await bench.apb.read(rec.REG_TRIM_STATUS)
    status = rec.TRIM_STATUS_LAYOUT.unpack(value)
    if not bench.build.osc_en:
        if value:
            problems.append(f"TRIM_STATUS reads {value:#x} without the oscillator unit")
    elif (status["coarse"], status["fine"], status["temp"]) != tuple(codes):
        problems.append(f"TRIM_STATUS {status}, codes in use {tuple(codes)}")
    for name in ("o_quiesce_req", "o_clamp", "o_part_rst_req"):
        value = getattr(dut, name).value.to_unsigned()
        if value:
            problems.append(f"{name} = {value:#06x} with the session idle")
    return problems


def session_clocks(bench, plan, indexes):
    """Counter clocks of a session, set while the block is idle. The PLL observation clock
    starts slow, because o_pll_req is low between sessions."""
    plan.measuring = plan.measures_counters(indexes)
    bench.counter_clocks(plan.measuring, pll_obs=False)


async def pll_obs_on_request(bench, plan):
    """In a session that checks trace counts, run the PLL observation clock at its measured
    rate only while o_pll_req is high. A trace counts it in PLL windows, which open only after
    the request and a qualified lock."""
    dut = bench.dut
    while True:
        await ValueChange(dut.o_pll_req)
        bench.pll_obs_clock(plan.measuring and bool(int(dut.o_pll_req.value)))


async def online_session(bench, plan, session, traffic, prediction):
    scan = bench.scan
    saved_delay = scan.ack_delay
    target = session.target
    if session.mode == "chatter":
        scan.chatter[target] = True
    elif session.mode == "late":
        high = plan.quiesce_units * rec.WDOG_UNIT_CYCLES - plan.debounce - 400
        scan.ack_delay = (high // 2, high)
    elif session.mode == "timeout":
        scan.ack_delay = (10_000_000, 10_000_000)
    if target < rec.NUM_PARTITIONS:
        bench.online_mask = 1 << target

    dropped = []

    async def drop():
        entry = plan.items[session.drop].entry
        if entry.kind == rec.KIND_LBIST:
            start = scan.shifts[target]
            await bench.until(lambda: scan.shifts[target] - start >= session.threshold, SESSION_LIMIT, "on-line LBIST")
        else:
            start = bench.memory.reads[target]
            await bench.until(lambda: bench.memory.reads[target] - start >= session.threshold, SESSION_LIMIT,
                              "on-line MBIST")
        scan.drop_ack(target)
        dropped.append(bench.cycle)

    session_clocks(bench, plan, session.indexes)
    dropper = cocotb.start_soon(drop()) if session.mode == "drop" else None
    since = bench.cycle
    if plan.events:
        bench.pll.use(session.pool)
    await bench.apb.write(rec.REG_SESSION_CTRL, rec.SESSION_CTRL_LAYOUT.pack(target=target, start=1))
    records = await traffic.run(pops=True)
    if dropper is not None:
        await dropper
    records += await bench.apb.drain()
    scan.ack_delay = saved_delay
    if target < rec.NUM_PARTITIONS:
        scan.chatter[target] = False
    bench.online_mask = 0

    prediction.expected = {}
    prediction.checks = {}
    must = may = 0
    problems = []
    if plan.events:
        prediction.trace_epochs = iter([epoch for epoch in bench.pll.epochs if epoch.rise >= since])
    prediction.session(session.indexes, True, dropped=session.drop, quiesce_timeout=session.mode == "timeout")
    prediction.trace_epochs = None
    if plan.events:
        must, may = clock_events(prediction, plan, bench, session.indexes, since)
        problems += epoch_problems(bench, plan, since)
    problems += compare(records, prediction.expected, prediction.checks)
    problems += prediction.activity_problems(records)

    sources = offline.record_sources(records) | must
    if session.mode == "timeout":
        sources |= 1 << rec.FAULT_QUIESCE_TIMEOUT
    if session.mode == "drop":
        sources |= 1 << rec.FAULT_QUIESCE_LOSS
    if traffic.key_fault:
        sources |= 1 << rec.FAULT_KEY_SEQUENCE
    seen = rec.FAULT_STATUS_LAYOUT.unpack(await bench.apb.fault_status())["sources"]
    sources |= seen & may
    if seen != sources:
        problems.append(f"FAULT_STATUS sources {seen:#x}, expected {sources:#x}")
    if seen:
        await bench.apb.write(rec.REG_FAULT_STATUS, seen)
    traffic.key_fault = False
    problems += await state_problems(bench, prediction.codes)
    log.info("on-line session of target %d (%s): %d records, acknowledge dropped at %s", target, session.mode,
             len(records), dropped)
    return records, [f"on-line session of target {target} ({session.mode}): {p}" for p in problems]


@cocotb.test(timeout_time=3_000_000 * CYCLE_NS, timeout_unit="ns")
async def random_sessions(dut):
    seed = int(os.environ.get("MBST_RANDOM_SEED", "1"))
    profile = os.environ.get("MBST_RANDOM_PROFILE", "base")
    bench = Bench(dut, seed=seed, build=rec.REDUCED_BUILD if profile == "reduced" else rec.DEFAULT_BUILD)
    plan = Plan(seed, bench, profile)
    bench.flash = RandomFlash(bench, plan.flash_rates)
    if plan.events:
        bench.pll = EventPll(bench, plan.clock_rng, plan.lock_units * rec.WDOG_UNIT_CYCLES, plan.clksel_timeout,
                             plan.opening_events)
        bench.pll.use(LBIST_EVENTS)
    plan.choose_trim_targets()
    for item in plan.items:
        log.info("entry %d: %s %s target %d weight %d retry %d, %s", plan.items.index(item),
                 rec.KIND_NAMES[item.entry.kind], "on-line" if item.entry.online else "off-line", item.entry.target,
                 item.entry.weight, item.entry.retry, item.role)
        if item.entry.kind == rec.KIND_LBIST and item.entry.seed_count:
            log.info("entry %d: N %d, seeds %d to %d, P %d", plan.items.index(item), item.entry.patterns,
                     item.entry.seed_base, item.entry.seed_base + item.entry.seed_count - 1, item.entry.period)
    log.info("%s build, budget %d, quiesce debounce %d, timeout %d, on-line sessions %s, lock timeout %d, "
             "clock-select timeout %d", profile, plan.budget, plan.debounce, plan.quiesce_units,
             [(session.target, session.mode) for session in plan.online], plan.lock_units, plan.clksel_timeout)

    traffic = Traffic(bench, random.Random(seed + 1))
    offline_entries = [index for index, item in enumerate(plan.items) if item.session is None]
    session_clocks(bench, plan, offline_entries)
    bench.start_task(pll_obs_on_request(bench, plan))
    for item in plan.dumps.values():
        bench.scan.record_words(item.entry.partition)
    await offline.start(bench, plan.scenario)
    if plan.dumps:
        bench.axi_write.backpressure(*plan.write_pauses)
    await offline.wait_boot(bench, 60_000)
    popped = await traffic.run(pops=False)
    assert not popped, "records popped during the off-line session"

    prediction = Prediction(plan, plan.scenario.fuse_codes)
    prediction.session(offline_entries, False)
    extra = 1 << rec.FAULT_KEY_SEQUENCE if traffic.key_fault else 0
    if bira.load_fuses(plan.scenario.fuse_words).corrupt:
        extra |= 1 << rec.FAULT_FUSE_CRC
    clock_problems = []
    if plan.events:
        must, may = clock_events(prediction, plan, bench, offline_entries, 0)
        seen = rec.FAULT_STATUS_LAYOUT.unpack(await bench.apb.fault_status())["sources"]
        extra |= must | (may & seen)
        clock_problems = epoch_problems(bench, plan, 0)
    records, problems = await offline.finish_session(bench, plan.scenario, prediction.expected, prediction.checks,
                                                     extra_sources=extra)
    problems += clock_problems
    problems += prediction.activity_problems(records)
    problems += await state_problems(bench, prediction.codes)
    problems += await dump_problems(bench, plan)
    problems = [f"off-line session: {problem}" for problem in problems]
    traffic.key_fault = False
    every = list(records)

    modes = []
    for session in plan.online:
        modes.append(session.mode)
        session_records, session_problems = await online_session(bench, plan, session, traffic, prediction)
        every += session_records
        problems += session_problems
    problems += traffic.problems

    cover = cover_points(plan, bench, every, modes)
    cover["seed"] = seed
    cover["profile"] = profile
    if plan.events:
        cover["clock events"] = dict(sorted(Counter(
            epoch.event if epoch.event_cycle() is not None or epoch.event in ("normal", "slow_ack", "chatter_short")
            else epoch.event + " (not reached)" for epoch in bench.pll.epochs).items()))
        cover["at-speed LBISTs by clock event"] = dict(sorted(prediction.fates.items()))
        cover["clock causes"] = dict(sorted(Counter(
            CAUSE_NAMES.get(r.cause, str(r.cause)) for r in every if r.cause in EVENT_SOURCES).items()))
        log.info("PLL requests:\n  %s", "\n  ".join(epoch.describe() for epoch in bench.pll.epochs))
    cover["LBISTs launching from carried chain content"] = dict(sorted(prediction.carried_launches.items()))
    cover["register actions"] = dict(sorted(traffic.actions.items()))
    cover["dump"] = [dump.status_name(item.status) for item in plan.dumps.values()]
    text = json.dumps(cover, indent=1, sort_keys=True)
    log.info("cover points:\n%s", text)
    Path(os.environ.get("MBST_COVER_FILE", "cover.json")).write_text(text + "\n")
    bench.monitors.finish()
    offline.conclude(bench, problems)
