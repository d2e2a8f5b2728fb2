"""Smoke test of mbst_sched against Python stand-ins for the slots, the
partitions and the result queue, with expected records from a small model of
the scheduling rules."""

import os
import random
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import pytest
import runner
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from model import records as rec

# build sizes and encodings from the package
NUM_PARTITIONS = rec.NUM_PARTITIONS
NUM_ENGINES = rec.NUM_ENGINES
SLOT_ENGINE_BASE = rec.SLOT_ENGINE_BASE
SLOT_OSC = rec.SLOT_OSC
NUM_SLOTS = rec.NUM_SLOTS
RQ_DEPTH = rec.RQ_DEPTH

KIND_LBIST, KIND_MBIST, KIND_TRIM, KIND_TRACE = rec.KIND_LBIST, rec.KIND_MBIST, rec.KIND_TRIM, rec.KIND_TRACE
PASS, RETRIED, FAIL = rec.STATUS_PASS, rec.STATUS_RETRIED, rec.STATUS_FAIL
TIMEOUT, SKIPPED = rec.STATUS_TIMEOUT, rec.STATUS_SKIPPED
DONE_PASS, DONE_FAIL, DONE_ABORTED, DONE_SKIPPED = rec.DONE_PASS, rec.DONE_FAIL, rec.DONE_ABORTED, rec.DONE_SKIPPED
CAUSE_NONE = rec.CAUSE_NONE
CAUSE_MISMATCH = rec.CAUSE_MISMATCH
CAUSE_WATCHDOG = rec.CAUSE_WATCHDOG
CAUSE_LOCK_LOSS = rec.CAUSE_LOCK_LOSS
CAUSE_LOCK_TIMEOUT = rec.CAUSE_LOCK_TIMEOUT
CAUSE_QUIESCE_TIMEOUT = rec.CAUSE_QUIESCE_TIMEOUT
CAUSE_QUIESCE_LOSS = rec.CAUSE_QUIESCE_LOSS
CAUSE_TARGET_TIMED_OUT = rec.CAUSE_TARGET_TIMED_OUT
CAUSE_OVER_BUDGET = rec.CAUSE_OVER_BUDGET
CAUSE_TOLERANCE = rec.CAUSE_TOLERANCE
CAUSE_LIMIT = rec.CAUSE_LIMIT
CAUSE_CLKSEL_TIMEOUT = rec.CAUSE_CLKSEL_TIMEOUT
CAUSE_CAPTURE_TIMEOUT = rec.CAUSE_CAPTURE_TIMEOUT
# cause table of the interface specification, not yet in the model's record constants
CAUSE_CAPTURE_STUCK = 15

SESSION_OFFLINE, SESSION_IDLE, SESSION_ONLINE = rec.SESSION_OFFLINE, rec.SESSION_IDLE, rec.SESSION_ONLINE

FAULT_LBIST_FAIL, FAULT_LBIST_TIMEOUT = rec.FAULT_LBIST_FAIL, rec.FAULT_LBIST_TIMEOUT
FAULT_MBIST_FAIL, FAULT_MBIST_TIMEOUT = rec.FAULT_MBIST_FAIL, rec.FAULT_MBIST_TIMEOUT
FAULT_OSC_FAIL, FAULT_OSC_TIMEOUT = rec.FAULT_OSC_FAIL, rec.FAULT_OSC_TIMEOUT
FAULT_PARITY = rec.FAULT_PARITY

DESC_W = rec.DESC_W
DONE_W = rec.DONE_W

# Scan dumps of the interface specification, not yet in the model: 18 fault sources, the dump
# status and sequence bits of the LBIST detail, and the dump result per partition.
DETAIL_DUMP_LSB = 88
DUMP_RESULT_W = 8
DUMP_COMPLETE, DUMP_TRUNCATED, DUMP_INCOMPLETE = 1, 2, 5


CONFIG_LAYOUT = rec.CONFIG_LAYOUT


def pack_config(**values):
    return CONFIG_LAYOUT.pack(**values)


def dump_result(status, sequence):
    """dump_result_t: the status in bits 2:0, sequence bits 4:0 above it."""
    return (sequence & 0x1F) << 3 | status

OK = (DONE_PASS, CAUSE_NONE, 0)
MISMATCH = (DONE_FAIL, CAUSE_MISMATCH, 0)

# Runs that end through an abort: the stand-in raises the event a number of
# cycles after the start and completes as aborted once the abort arrives.
ABORT_EVENTS = {
    "watchdog": (TIMEOUT, CAUSE_WATCHDOG),
    "lock_lost": (FAIL, CAUSE_LOCK_LOSS),
    "lock_timeout": (SKIPPED, CAUSE_LOCK_TIMEOUT),
    "clksel_timeout": (FAIL, CAUSE_CLKSEL_TIMEOUT),
    "quiesce_lost": (FAIL, CAUSE_QUIESCE_LOSS),
}

# A run whose capture channel sticks: the stand-in raises the stuck
# indication of its partition a number of cycles after the start and
# completes two cycles later as failed with the given cause.
CAPTURE_STUCK = "capture_stuck"


@dataclass
class Entry:
    kind: int
    target: int
    weight: int
    offline: int = 1
    online: int = 0
    retry: int = 0
    at_speed: int = 0
    # run length in cycles, random when 0
    cycles: int = 0
    # outcome per run: (done status, cause, new_repair), or (abort event, delay)
    runs: list = field(default_factory=lambda: [OK])
    # the partition loses its quiesce once the first run's completion is taken
    lost_before_retry: int = 0
    # dump result of the second run, from the dump stand-in, and how long after the run's
    # completion the dump ends
    dump: int = 0
    dump_tail: int = 0

    def desc(self, index):
        common = (
            self.kind
            | (self.target << 2)
            | (self.offline << 6)
            | (self.online << 7)
            | (self.retry << 8)
            | (self.weight << 16)
            | (0x0040 << 24)
        )
        # the seed carries the index so that the start payload can be checked
        fields = (0x5EED_0000 + index) | (1 << 64) | (1 << 88) | (self.at_speed << 112)
        return (fields << 64) | common

    def partition_kind(self):
        return self.kind in (KIND_LBIST, KIND_MBIST)

    def target_key(self):
        return self.target if self.partition_kind() else "osc"


def detail_of(entry, run):
    return (0xD0 << 80) | (entry << 8) | run


def model_records(entries, budget, selected, quiesce=None, repair_en=True, osc_en=True, stuck=None,
                  arms=None):
    """Records of one session. The schedules are built so that entries of one
    target run in index order, which makes the outcome independent of timing.
    quiesce is None, 'timeout' or 'loss' for the partition of an on-line
    session. stuck is the set of partitions with a stuck capture channel,
    which lasts until cold reset and grows with the session. arms, when given,
    collects the dump arms as (partition, interval): an LBIST first run
    recorded as fail with cause mismatch that is retried."""
    if stuck is None:
        stuck = set()
    records = {}
    timed_out = set()
    lost = False
    for index, entry in enumerate(entries):
        if not selected(entry):
            continue
        target = entry.target if entry.partition_kind() else 0

        def skip(cause, entry=entry, target=target):
            return (entry.kind, target, SKIPPED, 0, cause, 0)

        if not osc_en and not entry.partition_kind():
            # a build without the oscillator unit skips its entries
            records[index] = skip(CAUSE_NONE)
            continue
        if entry.target_key() in timed_out:
            records[index] = skip(CAUSE_TARGET_TIMED_OUT)
            continue
        if entry.kind == KIND_LBIST and entry.target in stuck:
            records[index] = skip(CAUSE_CAPTURE_STUCK)
            continue
        if quiesce == "timeout" and entry.partition_kind():
            records[index] = skip(CAUSE_QUIESCE_TIMEOUT)
            continue
        if lost and entry.partition_kind():
            records[index] = skip(CAUSE_QUIESCE_LOSS)
            continue
        if entry.weight > budget:
            records[index] = skip(CAUSE_OVER_BUDGET)
            continue

        for run, outcome in enumerate(entry.runs):
            if outcome[0] == CAPTURE_STUCK:
                # never retried, and a capture timeout carries no detail
                cause = outcome[2]
                detail = 0 if cause == CAUSE_CAPTURE_TIMEOUT else detail_of(index, run)
                stuck.add(entry.target)
                records[index] = (entry.kind, target, FAIL, run + 1, cause, detail)
                break
            if outcome[0] in ABORT_EVENTS:
                status, cause = ABORT_EVENTS[outcome[0]]
                detail = 0
                retry = outcome[0] == "watchdog" and entry.retry
            else:
                done, cause, new_repair = outcome
                status = {DONE_PASS: PASS, DONE_FAIL: FAIL, DONE_SKIPPED: SKIPPED}[done]
                detail = detail_of(index, run)
                retry = done == DONE_FAIL and (entry.retry or (new_repair and repair_en))
            if run == 0 and retry and arms is not None and entry.kind == KIND_LBIST and \
                    outcome[:2] == (DONE_FAIL, CAUSE_MISMATCH):
                arms.append((entry.target, (detail >> 64) & 0xFFFFFF))
            if run == 0 and retry and entry.lost_before_retry:
                records[index] = (entry.kind, target, FAIL, 1, CAUSE_QUIESCE_LOSS, detail)
                lost = True
                break
            if run == 0 and retry:
                continue
            if status == PASS and run == 1:
                status = RETRIED
            if status == TIMEOUT:
                timed_out.add(entry.target_key())
            if outcome[0] == "quiesce_lost":
                lost = True
            # the last run of an LBIST carries its dump result, which only a second run has
            if entry.kind == KIND_LBIST and run == 1:
                detail |= entry.dump << DETAIL_DUMP_LSB
            records[index] = (entry.kind, target, status, run + 1, cause, detail)
            break
    return records


def unpack_record(word):
    return vars(rec.ResultRecord.unpack(word))


class Slot:
    def __init__(self, entry, run, outcome, cycles):
        self.entry = entry
        self.run = run
        self.outcome = outcome
        self.countdown = cycles
        self.payload = None
        self.aborted = False


class Bench:
    def __init__(self, dut, entries, budget, seed):
        self.dut = dut
        self.entries = entries
        self.budget = budget
        self.rng = random.Random(seed)
        self.cycle = 0
        self.online = 0
        self.repair_en = True
        # slot stand-ins
        self.slots = [None] * NUM_SLOTS
        self.done_valid = 0
        self.done_payload = [0] * NUM_SLOTS
        self.finishing = None
        # abort sources, pulses due at a cycle
        self.events = []
        # partition stand-ins
        self.quiesce_mode = {}
        self.capture_stuck = 0
        self.requested = 0
        self.request_age = [0] * NUM_PARTITIONS
        self.window_open = 0
        self.closing = 0
        self.release_countdown = None
        # result queue stand-in
        self.rq_level = 0
        self.pop_interval = None
        self.records = []
        # bookkeeping from the first start to the last completion of an entry
        self.holding = {}
        self.first_slot = {}
        self.released_at = {}
        self.retries = set()
        self.dispatch_order = []
        self.last_start_cycle = -10
        self.session_ends = 0
        self.session_dones = 0
        self.faults = 0
        # dump stand-in: result and pending state per partition, the arms seen, and the end
        # wait, in cycles from the rise of the end request to the clear
        self.dump_results = [0] * NUM_PARTITIONS
        self.dump_pending = {}
        self.pending_driven = 0
        self.arms = []
        self.end_wait = 0
        self.end_request_since = None
        self.end_clear_driven = 1
        self.end_request_seen = 0
        self.end_waits = []

    def drive_idle(self):
        dut = self.dut
        dut.i_config.value = pack_config(budget=self.budget)
        dut.i_online_cmd.value = 0
        dut.i_sched_write.value = 0
        dut.i_sched_write_index.value = 0
        dut.i_sched_write_desc.value = 0
        dut.i_boot_status.value = 0
        dut.i_repair_ready.value = 0
        dut.i_done_valid.value = 0
        dut.i_done.value = 0
        dut.i_watchdog_expired.value = 0
        dut.i_lock_lost.value = 0
        dut.i_lock_timeout.value = 0
        dut.i_clksel_timeout.value = 0
        dut.i_quiesce_lost.value = 0
        dut.i_quiesce_timeout.value = 0
        dut.i_capture_stuck.value = 0
        dut.i_window_open.value = 0
        dut.i_release_done.value = 0
        dut.i_rq_level.value = 0
        dut.i_dump_pending.value = 0
        dut.i_dump_result.value = 0
        dut.i_dump_end_clear.value = 1

    def start_session_records(self, online):
        self.records = []
        self.requested = 0
        self.dispatch_order = []
        self.rq_level = 0
        self.online = online

    def retried(self, entry, run, outcome):
        """Whether the run just completed is followed by a second run."""
        if run == 1:
            return False
        item = self.entries[entry]
        if outcome[0] == CAPTURE_STUCK:
            return False
        if outcome[0] in ABORT_EVENTS:
            return outcome[0] == "watchdog" and bool(item.retry)
        return outcome[0] == DONE_FAIL and bool(item.retry or (outcome[2] and self.repair_en))

    def check_start(self, slot, start):
        desc = start & ((1 << DESC_W) - 1)
        online = (start >> DESC_W) & 1
        run = (start >> (DESC_W + 1)) & 1
        entry = (start >> (DESC_W + 2)) & 0x7F
        item = self.entries[entry]
        assert desc == item.desc(entry), f"entry {entry}: wrong descriptor"
        assert online == self.online, f"entry {entry}: wrong online flag"
        if item.kind == KIND_LBIST:
            assert not self.capture_stuck >> item.target & 1, f"entry {entry}: LBIST on a stuck channel"
        if run == 1:
            assert entry in self.retries, f"entry {entry}: second run not asked for"
            assert slot == self.first_slot[entry], f"entry {entry}: retry on another slot"
            self.retries.discard(entry)
        elif item.kind == KIND_LBIST:
            assert slot == item.target, f"entry {entry}: LBIST on slot {slot}"
        elif item.kind == KIND_MBIST:
            # An engine stays bound to its entry between a failing run and the
            # retry. The scheduler sees a release a cycle after the transfer and
            # dispatches from a registered verdict, so an engine freed in the
            # last three cycles may still look busy to it.
            bound = set(self.first_slot[held] for held in self.holding)
            recent = set(held for held, cycle in self.released_at.items() if self.cycle - cycle < 3)
            assert slot not in bound, f"entry {entry}: engine {slot} is bound"
            lower = range(SLOT_ENGINE_BASE, slot)
            assert all(e in bound or e in recent for e in lower), (
                f"entry {entry}: engine {slot} is not the lowest free engine"
            )
        else:
            assert slot == SLOT_OSC, f"entry {entry}: oscillator test on slot {slot}"
        if run == 0:
            assert entry not in self.holding, f"entry {entry} started twice"
            self.holding[entry] = item
            self.first_slot[entry] = slot
            self.dispatch_order.append(entry)

        # the dump unit clears the result of the partition at every start of its LBIST, and a
        # second run with a dump holds its completion until the dump ends
        if item.kind == KIND_LBIST:
            self.dump_results[item.target] = 0
            if run == 1 and item.dump:
                self.dump_results[item.target] = item.dump
                self.dump_pending[item.target] = None

        outcome = item.runs[run]
        state = Slot(entry, run, outcome, item.cycles or self.rng.randint(2, 24))
        if outcome[0] == CAPTURE_STUCK:
            _, delay, cause = outcome
            self.events.append((self.cycle + delay, CAPTURE_STUCK, item.target))
            state.countdown = delay + 2
            detail = 0 if cause == CAUSE_CAPTURE_TIMEOUT else detail_of(entry, run)
            state.payload = rec.DONE_LAYOUT.pack(status=DONE_FAIL, cause=cause, detail=detail)
        elif outcome[0] in ABORT_EVENTS:
            # the run hangs until the scheduler aborts it
            if outcome[0] != "quiesce_lost":
                self.events.append((self.cycle + outcome[1], outcome[0], slot))
            state.countdown = None
        else:
            status, cause, new_repair = outcome
            state.payload = rec.DONE_LAYOUT.pack(status=status, cause=cause, new_repair=new_repair,
                                                  detail=detail_of(entry, run))
        self.slots[slot] = state
        if outcome[0] == "quiesce_lost":
            self.events.append((self.cycle + outcome[1], "quiesce_lost", item.target))

    def step(self):
        """Called at each falling edge: sample the registered outputs and
        drive the inputs for the coming rising edge."""
        dut = self.dut
        self.cycle += 1

        # a completion that transferred at the last rising edge leaves its slot idle
        if self.finishing is not None:
            self.slots[self.finishing] = None
            self.done_valid &= ~(1 << self.finishing)
            self.finishing = None

        # completions transfer at the coming rising edge when valid and ready
        # are both high in this cycle
        ready = int(dut.o_done_ready.value)
        assert ready & (ready - 1) == 0, "o_done_ready is not one-hot"
        assert ready & ~self.done_valid == 0, "o_done_ready without valid"
        assert ready & self.pending_driven == 0, f"completion taken while its dump is pending: {ready:#x}"
        if ready:
            slot = ready.bit_length() - 1
            state = self.slots[slot]
            self.finishing = slot
            outcome = state.outcome
            if state.aborted and outcome[0] not in ABORT_EVENTS:
                outcome = ("aborted",)
            if self.retried(state.entry, state.run, outcome):
                self.retries.add(state.entry)
                item = self.entries[state.entry]
                if item.lost_before_retry:
                    self.events.append((self.cycle + 2, "quiesce_lost", item.target))
            else:
                del self.holding[state.entry]
                self.released_at[slot] = self.cycle

        # starts
        start_valid = int(dut.o_start_valid.value)
        if start_valid:
            assert start_valid & (start_valid - 1) == 0, "o_start_valid is not one-hot"
            assert self.cycle - self.last_start_cycle >= 2, "two starts in consecutive cycles"
            self.last_start_cycle = self.cycle
            slot = start_valid.bit_length() - 1
            assert self.slots[slot] is None, f"start on busy slot {slot}"
            self.check_start(slot, int(dut.o_start.value))

        # budget and one test per partition
        weight = sum(item.weight for item in self.holding.values())
        assert weight <= self.budget, f"running weight {weight} over budget {self.budget}"
        partitions = [item.target for item in self.holding.values() if item.partition_kind()]
        assert len(partitions) == len(set(partitions)), f"partition shared: {partitions}"

        # aborts end a run that has not completed yet
        abort = int(dut.o_abort.value)
        for slot, state in enumerate(self.slots):
            if state is None or not abort >> slot & 1:
                continue
            if not self.done_valid >> slot & 1 and not state.aborted:
                state.aborted = True
                state.countdown = 2
                state.payload = DONE_ABORTED

        # slot stand-ins count down and then hold their completion
        for slot, state in enumerate(self.slots):
            if state is None or state.countdown is None or self.done_valid >> slot & 1:
                continue
            state.countdown -= 1
            if state.countdown == 0:
                self.done_valid |= 1 << slot
                self.done_payload[slot] = state.payload
        # dump stand-in: a pending dump ends dump_tail cycles after its run completes
        pending = 0
        for partition, ends in list(self.dump_pending.items()):
            if ends is None and self.done_valid >> partition & 1:
                state = self.slots[partition]
                ends = self.cycle + self.entries[state.entry].dump_tail
                self.dump_pending[partition] = ends
            if ends is not None and self.cycle >= ends:
                del self.dump_pending[partition]
            else:
                pending |= 1 << partition
        dut.i_dump_pending.value = pending
        self.pending_driven = pending
        results = 0
        for partition, result in enumerate(self.dump_results):
            results |= result << (partition * DUMP_RESULT_W)
        dut.i_dump_result.value = results
        if int(dut.o_dump_arm_valid.value):
            self.arms.append((int(dut.o_dump_arm_partition.value), int(dut.o_dump_arm_interval.value)))

        done = 0
        for slot in range(NUM_SLOTS):
            done |= self.done_payload[slot] << (slot * DONE_W)
        dut.i_done.value = done
        dut.i_done_valid.value = self.done_valid

        # abort sources due in this cycle
        watchdog = 0
        lock = {"lock_lost": 0, "lock_timeout": 0, "clksel_timeout": 0}
        quiesce_lost = 0
        quiesce_timeout = 0
        for event in [event for event in self.events if event[0] == self.cycle]:
            self.events.remove(event)
            _, name, where = event
            if name == "watchdog":
                watchdog |= 1 << where
            elif name == "quiesce_lost":
                quiesce_lost |= 1 << where
                self.closing |= 1 << where
            elif name == "quiesce_timeout":
                quiesce_timeout |= 1 << where
            elif name == CAPTURE_STUCK:
                self.capture_stuck |= 1 << where
            else:
                lock[name] = 1
        dut.i_watchdog_expired.value = watchdog
        dut.i_lock_lost.value = lock["lock_lost"]
        dut.i_lock_timeout.value = lock["lock_timeout"]
        dut.i_clksel_timeout.value = lock["clksel_timeout"]
        dut.i_quiesce_lost.value = quiesce_lost
        dut.i_quiesce_timeout.value = quiesce_timeout
        dut.i_capture_stuck.value = self.capture_stuck

        # result queue, whose level counts a push or a pop from the next cycle
        dut.i_rq_level.value = self.rq_level
        if int(dut.o_push_valid.value):
            assert self.rq_level < RQ_DEPTH, "push into a full queue"
            record = unpack_record(int(dut.o_push_record.value))
            if record["runs"] == 0:
                self.dispatch_order.append(record["entry"])
            elif record["entry"] in self.holding:
                # a retry that was dropped ends without another completion
                del self.holding[record["entry"]]
                self.retries.discard(record["entry"])
            self.records.append(record)
            self.rq_level += 1
        if self.pop_interval and self.cycle % self.pop_interval == 0 and self.rq_level:
            self.rq_level -= 1

        # partition stand-ins: a window opens a few cycles after its request,
        # or times out, and a window that lost its quiesce closes once idle
        request = int(dut.o_window_request.value)
        self.requested |= request
        busy = int(dut.o_partition_busy.value)
        for partition in range(NUM_PARTITIONS):
            if request >> partition & 1:
                self.request_age[partition] += 1
                if self.request_age[partition] == 4:
                    if self.quiesce_mode.get(partition) == "timeout":
                        self.events.append((self.cycle + 3, "quiesce_timeout", partition))
                    else:
                        self.window_open |= 1 << partition
            else:
                self.request_age[partition] = 0
            if self.closing >> partition & 1 and not busy >> partition & 1:
                self.window_open &= ~(1 << partition)
        # session end wait: the end comes only in the cycle after one with the request and the
        # clear, and the clear is held off for end_wait cycles of the request
        end_request = int(dut.o_dump_end_request.value)
        if int(dut.o_session_end.value):
            assert self.end_request_seen and self.end_clear_driven, "session end without a cleared end request"
            self.end_waits.append(self.cycle - self.end_request_since)
            self.end_request_since = None
        elif self.end_request_since is not None:
            assert end_request, "end request dropped before the session end"
        if end_request and self.end_request_since is None:
            self.end_request_since = self.cycle
            assert busy == 0 and self.done_valid == 0 and not self.dump_pending, "end request before the drain"
        clear = int(end_request and self.cycle - self.end_request_since >= self.end_wait)
        dut.i_dump_end_clear.value = clear
        self.end_clear_driven = clear
        self.end_request_seen = end_request
        if int(dut.o_session_end.value):
            self.session_ends += 1
            assert busy == 0, "session end with a partition busy"
            assert self.done_valid == 0, "session end with a completion waiting"
            self.window_open = 0
            self.closing = 0
            self.release_countdown = 6
        release_done = 0
        if self.release_countdown is not None:
            self.release_countdown -= 1
            if self.release_countdown == 0:
                release_done = 1
                self.release_countdown = None
        dut.i_window_open.value = self.window_open
        dut.i_release_done.value = release_done

        if int(dut.o_session_done.value):
            self.session_dones += 1
        self.faults |= int(dut.o_fault_events.value)

    async def run_until(self, condition, limit):
        for _ in range(limit):
            await FallingEdge(self.dut.i_clk)
            self.step()
            if condition():
                return
        raise AssertionError("timed out waiting for the scheduler")

    async def online_session(self, target, limit=4000):
        self.start_session_records(online=1)
        dones = self.session_dones
        self.dut.i_online_cmd.value = 1 | (target << 1)
        await FallingEdge(self.dut.i_clk)
        self.step()
        self.dut.i_online_cmd.value = 0
        await self.run_until(lambda: self.session_dones == dones + 1, limit)
        assert int(self.dut.o_session_target.value) == target
        assert int(self.dut.o_session_state.value) == SESSION_IDLE


def check_session(bench, expected, online, parity=False):
    got = {}
    for record in bench.records:
        assert record["entry"] not in got, f"entry {record['entry']}: two records"
        got[record["entry"]] = record
    assert sorted(got) == sorted(expected), f"records for {sorted(got)}, expected {sorted(expected)}"
    for entry, wanted in expected.items():
        record = got[entry]
        actual = tuple(record[name] for name in ("kind", "target", "status", "runs", "cause", "detail"))
        assert actual == wanted, f"entry {entry}: record {actual}, expected {wanted}"
        assert record["online"] == online, f"entry {entry}: online flag"
        assert record["reserved"] == 0

    # no entry is passed over more than four times
    assert sorted(bench.dispatch_order) == sorted(expected)
    for position, entry in enumerate(bench.dispatch_order):
        passed = sum(1 for earlier in bench.dispatch_order[:position] if earlier > entry)
        assert passed <= 4, f"entry {entry} passed over {passed} times"

    # fault sources of the records
    faults = 0
    for kind, _, status, _, _, _ in expected.values():
        base = {KIND_LBIST: FAULT_LBIST_FAIL, KIND_MBIST: FAULT_MBIST_FAIL}.get(kind, FAULT_OSC_FAIL)
        if status == FAIL:
            faults |= 1 << base
        elif status == TIMEOUT:
            faults |= 1 << (base + 1)
    test_sources = 0x3F
    assert bench.faults & test_sources == faults, f"faults {bench.faults:#x}, expected {faults:#x}"
    assert bool(bench.faults & (1 << FAULT_PARITY)) == parity
    bench.faults = 0


def partition_status(entries, expected):
    tested = 0
    failed = 0
    for index, (_, target, status, runs, _, _) in expected.items():
        if entries[index].partition_kind() and runs:
            tested |= 1 << target
            if status in (FAIL, TIMEOUT):
                failed |= 1 << target
    return tested, failed


async def start_bench(dut, entries, budget, seed):
    bench = Bench(dut, entries, budget, seed)
    bench.drive_idle()
    dut.i_rst_n.value = 0
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start(start_high=False))
    for _ in range(4):
        await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    # boot writes the schedule one entry a cycle, then reports done
    for index, entry in enumerate(entries):
        await FallingEdge(dut.i_clk)
        dut.i_sched_write.value = 1
        dut.i_sched_write_index.value = index
        dut.i_sched_write_desc.value = entry.desc(index)
    await FallingEdge(dut.i_clk)
    dut.i_sched_write.value = 0
    dut.i_boot_status.value = rec.BOOT_STATUS_PORT_LAYOUT.pack(done=1, valid=1, entries=len(entries))
    for _ in range(5):
        await FallingEdge(dut.i_clk)
        assert int(dut.o_session_state.value) != SESSION_OFFLINE, "session before repair ready"
    dut.i_repair_ready.value = 1
    return bench


async def offline_session(bench, limit=4000):
    await bench.run_until(lambda: bench.session_dones == 1, limit)
    assert int(bench.dut.o_session_state.value) == SESSION_IDLE
    assert bench.session_ends == 1


def offline(entry):
    return entry.offline


def online_for(target):
    def selected(entry):
        if not entry.online:
            return False
        if target == NUM_PARTITIONS:
            return not entry.partition_kind()
        return entry.partition_kind() and entry.target == target

    return selected


@cocotb.test()
async def quiet_after_reset(dut):
    """From the first clock edge out of a cold reset until boot is done, the
    scheduler raises no fault event, arms no dump and starts, aborts or records
    nothing."""
    bench = Bench(dut, [], budget=4, seed=31)
    bench.drive_idle()
    dut.i_rst_n.value = 0
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start(start_high=False))
    for _ in range(4):
        await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    # the outputs read here are the ones taken at the first edge out of reset
    outputs = ("o_fault_events", "o_start_valid", "o_abort", "o_push_valid", "o_session_end",
               "o_session_done", "o_window_request", "o_partition_busy", "o_dump_arm_valid",
               "o_dump_end_request")
    for cycle in range(40):
        active = {name: int(getattr(dut, name).value) for name in outputs}
        active = {name: value for name, value in active.items() if value}
        assert not active, f"cycle {cycle} after reset: {active}"
        assert int(dut.o_session_state.value) != SESSION_OFFLINE, f"cycle {cycle} after reset: session"
        await FallingEdge(dut.i_clk)


@cocotb.test()
async def offline_then_online(dut):
    """Off-line session over a short schedule, then an on-line session for
    partition 4."""
    budget = 10
    entries = [
        Entry(KIND_LBIST, 0, 4, cycles=60),
        Entry(KIND_MBIST, 0, 2),
        Entry(KIND_LBIST, 1, 4),
        Entry(KIND_MBIST, 2, 5, runs=[MISMATCH]),
        Entry(KIND_TRIM, 0, 2),
        Entry(KIND_LBIST, 3, 12),
        Entry(KIND_MBIST, 4, 1, offline=0, online=1),
        Entry(KIND_LBIST, 5, 3, retry=1, runs=[MISMATCH, MISMATCH]),
        Entry(KIND_MBIST, 6, 2, runs=[(DONE_FAIL, CAUSE_MISMATCH, 1), OK]),
        Entry(KIND_TRACE, 0, 1, runs=[(DONE_FAIL, CAUSE_LIMIT, 0)]),
        Entry(KIND_MBIST, 1, 3, retry=1, runs=[MISMATCH, OK]),
        Entry(KIND_LBIST, 4, 2, online=1),
        Entry(KIND_MBIST, 7, 3),
        Entry(KIND_MBIST, 8, 3),
        Entry(KIND_MBIST, 9, 3),
        Entry(KIND_TRIM, 0, 1, runs=[(DONE_FAIL, CAUSE_TOLERANCE, 0)]),
    ]
    bench = await start_bench(dut, entries, budget, seed=7)

    await offline_session(bench)
    expected = model_records(entries, budget, offline)
    check_session(bench, expected, online=0)
    tested, failed = partition_status(entries, expected)
    assert int(dut.o_partition_tested.value) == tested
    assert int(dut.o_partition_failed.value) == failed

    await bench.online_session(4)
    expected = model_records(entries, budget, online_for(4))
    check_session(bench, expected, online=1)
    tested, failed = partition_status(entries, expected)
    assert int(dut.o_partition_tested.value) == tested
    assert int(dut.o_partition_failed.value) == failed


@cocotb.test()
async def random_outcomes(dut):
    """Longer schedule with random kinds, weights and outcomes."""
    rng = random.Random(11)
    budget = 9
    entries = []
    for _ in range(48):
        kind = rng.choice([KIND_LBIST, KIND_MBIST, KIND_MBIST, KIND_TRIM, KIND_TRACE])
        target = rng.randrange(NUM_PARTITIONS) if kind in (KIND_LBIST, KIND_MBIST) else 0
        runs = [rng.choice([OK, (DONE_FAIL, CAUSE_MISMATCH, rng.randint(0, 1))]) for _ in range(2)]
        entries.append(
            Entry(
                kind,
                target,
                rng.randint(0, 11),
                retry=rng.randint(0, 1),
                runs=runs,
                offline=int(rng.random() < 0.9),
            )
        )
    bench = await start_bench(dut, entries, budget, seed=3)
    await offline_session(bench, 20000)
    check_session(bench, model_records(entries, budget, offline), online=0)


@cocotb.test()
async def aborts_and_timeouts(dut):
    """Watchdog expiry with and without a retry, timed-out targets and a lock
    loss."""
    budget = 20
    entries = [
        Entry(KIND_LBIST, 0, 2, retry=1, runs=[("watchdog", 10), OK]),
        Entry(KIND_MBIST, 2, 2, runs=[("watchdog", 8)]),
        Entry(KIND_LBIST, 3, 2, retry=1, at_speed=1, runs=[("lock_lost", 6)]),
        Entry(KIND_TRACE, 0, 1, runs=[("watchdog", 5)]),
        Entry(KIND_LBIST, 2, 2),
        Entry(KIND_TRIM, 0, 1),
        Entry(KIND_MBIST, 5, 2, retry=1, runs=[("watchdog", 12), ("watchdog", 7)]),
        Entry(KIND_LBIST, 5, 2),
        Entry(KIND_MBIST, 6, 2, runs=[(DONE_SKIPPED, CAUSE_NONE, 0)]),
        Entry(KIND_LBIST, 7, 2),
    ]
    bench = await start_bench(dut, entries, budget, seed=5)
    await offline_session(bench)
    expected = model_records(entries, budget, offline)
    check_session(bench, expected, online=0)
    tested, failed = partition_status(entries, expected)
    assert int(dut.o_partition_tested.value) == tested
    assert int(dut.o_partition_failed.value) == failed


@cocotb.test()
async def clock_events(dut):
    """Lock timeout and clock-select timeout of at-speed LBIST. The budget
    lets one test run at a time."""
    budget = 2
    entries = [
        Entry(KIND_LBIST, 5, 2, at_speed=1, retry=1, runs=[("lock_timeout", 6)]),
        Entry(KIND_LBIST, 6, 2, at_speed=1, retry=1, runs=[("clksel_timeout", 9)]),
        Entry(KIND_LBIST, 7, 2, at_speed=1),
        Entry(KIND_MBIST, 5, 2),
    ]
    bench = await start_bench(dut, entries, budget, seed=9)
    await offline_session(bench)
    check_session(bench, model_records(entries, budget, offline), online=0)


@cocotb.test()
async def online_quiesce(dut):
    """On-line sessions whose quiesce times out or drops mid-test, then the
    clock unit."""
    budget = 8
    entries = [
        Entry(KIND_MBIST, 1, 1),
        Entry(KIND_LBIST, 7, 2, offline=0, online=1),
        Entry(KIND_MBIST, 7, 2, offline=0, online=1),
        Entry(KIND_MBIST, 8, 2, offline=0, online=1, retry=1, runs=[("quiesce_lost", 6)]),
        Entry(KIND_LBIST, 8, 2, offline=0, online=1),
        Entry(KIND_TRIM, 0, 2, offline=0, online=1),
        Entry(KIND_MBIST, 8, 2, offline=0, online=1),
        Entry(KIND_TRACE, 0, 2, offline=0, online=1),
    ]
    bench = await start_bench(dut, entries, budget, seed=13)
    await offline_session(bench)
    check_session(bench, model_records(entries, budget, offline), online=0)

    bench.quiesce_mode = {7: "timeout"}
    await bench.online_session(7)
    expected = model_records(entries, budget, online_for(7), quiesce="timeout")
    check_session(bench, expected, online=1)
    assert int(dut.o_partition_tested.value) == 0

    bench.quiesce_mode = {}
    await bench.online_session(8)
    expected = model_records(entries, budget, online_for(8), quiesce="loss")
    check_session(bench, expected, online=1)
    tested, failed = partition_status(entries, expected)
    assert int(dut.o_partition_tested.value) == tested
    assert int(dut.o_partition_failed.value) == failed

    await bench.online_session(NUM_PARTITIONS)
    check_session(bench, model_records(entries, budget, online_for(NUM_PARTITIONS)), online=1)


@cocotb.test()
async def quiesce_loss_before_retry(dut):
    """The partition loses its quiesce after a first run that allocated a new
    repair, before the verifying run starts. The retry is dropped, and the
    record keeps the first run's detail with cause quiesce loss. A later test
    of the partition is skipped."""
    budget = 8
    entries = [
        Entry(KIND_MBIST, 1, 1),
        Entry(KIND_MBIST, 10, 2, offline=0, online=1, runs=[(DONE_FAIL, CAUSE_MISMATCH, 1), OK],
              lost_before_retry=1),
        Entry(KIND_LBIST, 10, 2, offline=0, online=1),
        Entry(KIND_LBIST, 11, 2, offline=0, online=1, retry=1, runs=[MISMATCH, OK], lost_before_retry=1),
    ]
    bench = await start_bench(dut, entries, budget, seed=37)
    await offline_session(bench)
    check_session(bench, model_records(entries, budget, offline), online=0)

    for target in (10, 11):
        await bench.online_session(target)
        expected = model_records(entries, budget, online_for(target))
        check_session(bench, expected, online=1)
        first = min(expected)
        assert expected[first][4] == CAUSE_QUIESCE_LOSS and expected[first][5] != 0
        tested, failed = partition_status(entries, expected)
        assert int(dut.o_partition_tested.value) == tested
        assert int(dut.o_partition_failed.value) == failed


@cocotb.test()
async def queue_backpressure(dut):
    """An on-line session that finds the result queue nearly full waits for
    firmware to pop records, skips included."""
    budget = 8
    entries = [Entry(KIND_MBIST, 1, 1)]
    entries += [
        Entry(kind, 9, weight, offline=0, online=1, cycles=3)
        for kind, weight in [
            (KIND_LBIST, 2),
            (KIND_MBIST, 12),
            (KIND_MBIST, 2),
            (KIND_LBIST, 9),
            (KIND_LBIST, 1),
            (KIND_MBIST, 3),
        ]
    ]
    bench = await start_bench(dut, entries, budget, seed=17)
    await offline_session(bench)
    check_session(bench, model_records(entries, budget, offline), online=0)

    bench.start_session_records(online=1)
    bench.rq_level = RQ_DEPTH - 2
    bench.dut.i_rq_level.value = bench.rq_level
    bench.pop_interval = 50
    dones = bench.session_dones
    bench.dut.i_online_cmd.value = 1 | (9 << 1)
    await FallingEdge(dut.i_clk)
    bench.step()
    bench.dut.i_online_cmd.value = 0
    # the two free reservations fill the queue, and every later record waits
    # for a pop
    await bench.run_until(lambda: bench.rq_level == RQ_DEPTH, 400)
    await bench.run_until(lambda: bench.session_dones == dones + 1, 4000)
    check_session(bench, model_records(entries, budget, online_for(9)), online=1)


def flip_schedule_bit(dut, index, bit):
    word = dut.u_ram.g_array.mem_r[index]
    word.value = int(word.value) ^ (1 << bit)


@cocotb.test()
async def schedule_parity(dut):
    """A schedule word with bad parity is dispatched as a skip. A retry whose
    descriptor reads back with bad parity is dropped, and the entry ends with
    the outcome and detail of its first run."""
    budget = 8
    entries = [
        Entry(KIND_MBIST, 1, 1),
        Entry(KIND_LBIST, 2, 1),
        Entry(KIND_MBIST, 3, 1, retry=1, cycles=40, runs=[MISMATCH, OK]),
        Entry(KIND_LBIST, 4, 1),
    ]
    bench = await start_bench(dut, entries, budget, seed=19)
    flip_schedule_bit(dut, 1, 150)
    await bench.run_until(lambda: 2 in bench.holding, 200)
    flip_schedule_bit(dut, 2, 100)
    await offline_session(bench)
    expected = model_records(entries, budget, offline)
    expected[1] = (KIND_LBIST, 2, SKIPPED, 0, CAUSE_NONE, 0)
    expected[2] = (KIND_MBIST, 3, FAIL, 1, CAUSE_MISMATCH, detail_of(2, 0))
    check_session(bench, expected, online=0, parity=True)
    tested, failed = partition_status(entries, expected)
    assert int(dut.o_partition_tested.value) == tested
    assert int(dut.o_partition_failed.value) == failed


@cocotb.test()
async def window_parity(dut):
    """A window entry whose flops lose their parity is dispatched as a skip."""
    budget = 1
    entries = [Entry(KIND_LBIST, partition, 1, cycles=40) for partition in range(6)]
    bench = await start_bench(dut, entries, budget, seed=23)
    await bench.run_until(lambda: 0 in bench.holding, 200)
    for _ in range(4):
        await FallingEdge(dut.i_clk)
        bench.step()
    # entries 1 to 4 wait in the window, entry 2 at position 1
    window = dut.u_window.desc_r
    window.value = int(window.value) ^ (1 << (DESC_W + 130))
    await offline_session(bench)
    expected = model_records(entries, budget, offline)
    expected[2] = (KIND_LBIST, 2, SKIPPED, 0, CAUSE_NONE, 0)
    check_session(bench, expected, online=0, parity=True)
    assert bench.dispatch_order[:3] == [0, 2, 1]


@cocotb.test()
async def reservation_upset(dut):
    """Bit 5 of the reservation count flips while three tests run. The flip
    brings the queue level and the count to exactly the queue depth, so
    dispatch waits until the running tests have pushed their records. The
    session then completes with the parity fault raised."""
    budget = 3
    entries = [Entry(KIND_LBIST, partition, 1, cycles=30) for partition in range(8)]
    entries.append(Entry(KIND_MBIST, 9, 1, retry=1, cycles=30, runs=[MISMATCH, OK]))
    bench = await start_bench(dut, entries, budget, seed=41)
    upset = 1 << 5
    running = 3
    bench.rq_level = RQ_DEPTH - upset - running
    dut.i_rq_level.value = bench.rq_level

    # three weight-1 tests fill the budget and none completes before the flip
    await bench.run_until(lambda: len(bench.holding) == running, 200)
    assert not bench.records and len(bench.dispatch_order) == running
    count = dut.reservations_r
    count.value = int(count.value) ^ upset
    await offline_session(bench)
    check_session(bench, model_records(entries, budget, offline), online=0, parity=True)


@cocotb.test()
async def reduced_build(dut):
    """Build without on-line mode, repair and oscillator unit: oscillator
    entries are skipped, a new repair asks for no retry, and an on-line
    command starts nothing."""
    assert os.environ.get("SCHED_BUILD") == "reduced", "runs only on the reduced build"
    budget = 6
    entries = [
        Entry(KIND_LBIST, 0, 2),
        Entry(KIND_MBIST, 1, 2, runs=[(DONE_FAIL, CAUSE_MISMATCH, 1), OK]),
        Entry(KIND_TRIM, 0, 1),
        Entry(KIND_MBIST, 2, 2, retry=1, runs=[MISMATCH, OK]),
        Entry(KIND_TRACE, 0, 9),
        Entry(KIND_LBIST, 3, 2, online=1),
    ]
    bench = await start_bench(dut, entries, budget, seed=29)
    bench.repair_en = False
    await offline_session(bench)
    expected = model_records(entries, budget, offline, repair_en=False, osc_en=False)
    check_session(bench, expected, online=0)

    bench.start_session_records(online=1)
    dut.i_online_cmd.value = 1 | (3 << 1)
    await FallingEdge(dut.i_clk)
    bench.step()
    dut.i_online_cmd.value = 0
    for _ in range(40):
        await FallingEdge(dut.i_clk)
        bench.step()
        assert int(dut.o_session_state.value) == SESSION_IDLE
    assert not bench.records
    assert int(dut.o_start_valid.value) == 0


@cocotb.test()
async def capture_stuck(dut):
    """An LBIST whose capture channel sticks is not retried, whether it ends
    with a capture timeout or with a mismatch found while its last capture was
    in flight. Later LBIST entries of the partition are skipped with cause
    capture stuck in this and later sessions, without a window request, while
    MBIST of the group runs. In a later on-line session the window of the
    partition times out, and its MBIST is skipped with quiesce timeout."""
    budget = 8
    entries = [
        Entry(KIND_LBIST, 3, 2, retry=1, runs=[(CAPTURE_STUCK, 12, CAUSE_CAPTURE_TIMEOUT), OK]),
        Entry(KIND_LBIST, 3, 2, retry=1),
        Entry(KIND_MBIST, 3, 2, runs=[MISMATCH]),
        Entry(KIND_LBIST, 4, 2, retry=1, runs=[(CAPTURE_STUCK, 9, CAUSE_MISMATCH), OK]),
        Entry(KIND_MBIST, 4, 2),
        Entry(KIND_LBIST, 3, 2),
        Entry(KIND_LBIST, 5, 2, retry=1, runs=[MISMATCH, OK]),
        Entry(KIND_LBIST, 3, 2, offline=0, online=1),
        Entry(KIND_MBIST, 3, 2, offline=0, online=1),
        Entry(KIND_LBIST, 4, 2, offline=0, online=1, retry=1),
    ]
    stuck = set()
    bench = await start_bench(dut, entries, budget, seed=43)
    await offline_session(bench)
    expected = model_records(entries, budget, offline, stuck=stuck)
    assert stuck == {3, 4}
    assert expected[1][4] == CAUSE_CAPTURE_STUCK and expected[2][2] == FAIL
    check_session(bench, expected, online=0)
    tested, failed = partition_status(entries, expected)
    assert int(dut.o_partition_tested.value) == tested
    assert int(dut.o_partition_failed.value) == failed

    # the window of a stuck partition cannot open, so its request times out
    bench.quiesce_mode = {3: "timeout"}
    await bench.online_session(3)
    expected = model_records(entries, budget, online_for(3), quiesce="timeout", stuck=stuck)
    assert expected[7][4] == CAUSE_CAPTURE_STUCK and expected[8][4] == CAUSE_QUIESCE_TIMEOUT
    check_session(bench, expected, online=1)

    # a session of LBIST entries of a stuck partition asks for no window
    bench.quiesce_mode = {}
    await bench.online_session(4)
    expected = model_records(entries, budget, online_for(4), stuck=stuck)
    check_session(bench, expected, online=1)
    assert bench.requested == 0, f"window requests {bench.requested:#x}"
    assert int(dut.o_partition_tested.value) == 0


DEFAULT_TESTS = [
    "quiet_after_reset",
    "offline_then_online",
    "random_outcomes",
    "aborts_and_timeouts",
    "clock_events",
    "online_quiesce",
    "quiesce_loss_before_retry",
    "queue_backpressure",
    "schedule_parity",
    "window_parity",
    "reservation_upset",
    "capture_stuck",
    "scan_dumps",
]

@cocotb.test()
async def scan_dumps(dut):
    """Dump arms for retried LBIST mismatches only, completions of dumping runs held until
    their dumps end, the dump result in the record of the last run only, and the session end
    held until the dump unit clears it, off-line and on-line."""
    budget = 8
    complete = dump_result(DUMP_COMPLETE, 3)
    incomplete = dump_result(DUMP_INCOMPLETE, 30)
    truncated = dump_result(DUMP_TRUNCATED, 17)
    entries = [
        Entry(KIND_LBIST, 1, 2, retry=1, runs=[MISMATCH, OK], dump=complete, dump_tail=40),
        Entry(KIND_LBIST, 2, 2, retry=1, runs=[MISMATCH, MISMATCH], dump=incomplete, dump_tail=3),
        Entry(KIND_LBIST, 3, 2, retry=1, runs=[("watchdog", 12), OK]),
        Entry(KIND_LBIST, 4, 2, runs=[MISMATCH]),
        Entry(KIND_MBIST, 5, 2, retry=1, runs=[MISMATCH, OK]),
        Entry(KIND_LBIST, 6, 2, retry=1, runs=[OK, MISMATCH]),
        # over budget, after a dumping run of the same partition whose result is still up
        Entry(KIND_LBIST, 1, 12),
        Entry(KIND_LBIST, 7, 2, retry=1, runs=[MISMATCH, OK], dump=truncated, dump_tail=0),
        Entry(KIND_LBIST, 9, 2, offline=0, online=1, retry=1, runs=[MISMATCH, OK], dump=complete,
              dump_tail=25),
        Entry(KIND_LBIST, 9, 2, offline=0, online=1),
        Entry(KIND_LBIST, 11, 2, offline=0, online=1, retry=1, runs=[MISMATCH, OK],
              lost_before_retry=1),
    ]
    bench = await start_bench(dut, entries, budget, seed=41)
    bench.end_wait = 30
    await offline_session(bench)
    arms = []
    expected = model_records(entries, budget, offline, arms=arms)
    check_session(bench, expected, online=0)
    assert sorted(bench.arms) == sorted(arms), f"arms {bench.arms}, expected {arms}"
    assert [partition for partition, _ in arms] == [1, 2, 7]
    assert bench.end_waits == [bench.end_wait + 1], bench.end_waits
    assert expected[0][5] >> DETAIL_DUMP_LSB == complete and expected[6][5] == 0

    for target, wait in ((9, 12), (11, 0)):
        bench.arms = []
        bench.end_wait = wait
        await bench.online_session(target)
        arms = []
        expected = model_records(entries, budget, online_for(target), arms=arms)
        check_session(bench, expected, online=1)
        assert sorted(bench.arms) == sorted(arms), f"arms {bench.arms}, expected {arms}"
        assert bench.end_waits[-1] == wait + 1, bench.end_waits
    # the dropped retry of partition 11 was armed, and its record keeps the first run's detail
    assert arms == [(11, (detail_of(10, 0) >> 64) & 0xFFFFFF)]
    assert expected[10][4] == CAUSE_QUIESCE_LOSS and expected[10][5] == detail_of(10, 0)


SOURCES = ["rtl/common/common.f", "rtl/sched/sched.f"]

BUILDS = {
    "default": ({}, DEFAULT_TESTS),
    "reduced": ({"ONLINE_EN": 0, "REPAIR_EN": 0, "OSC_EN": 0}, ["quiet_after_reset", "reduced_build"]),
}


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_sched_smoke(build):
    parameters, tests = BUILDS[build]
    runner.run(
        Path(__file__),
        toplevel="mbst_sched",
        sources=SOURCES,
        parameters=parameters,
        testcase=tests,
        env={"SCHED_BUILD": build},
        name=f"sched/smoke-{build}",
    )
