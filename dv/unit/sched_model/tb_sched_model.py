import random
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from model import records as rec
from model.sched import Cycle, Entry, SchedModel, session_entries

BOOT_STATUS_FIELDS = rec.BOOT_STATUS_PORT_LAYOUT
SESSION_LIMIT = 40000
TRACE_DIR = Path(__file__).resolve().parents[3] / "build" / "model"
LAG = 3
CLOCK_HOLD = True
SKIP_LATENCY = 2


def describe(view):
    words = [f"{view.cycle:6d}"]
    if view.start_valid:
        fields = rec.START_LAYOUT.unpack(view.start)
        words.append(f"start e{fields['entry']}r{fields['run']}@s{view.start_valid.bit_length() - 1}")
    granted = view.done_valid & view.done_ready
    if granted:
        slot = granted.bit_length() - 1
        words.append(f"take s{slot}:{rec.DONE_LAYOUT.get(view.done[slot], 'status')}")
    if view.push_valid:
        record = rec.ResultRecord.unpack(view.push_record)
        words.append(f"push e{record.entry} st{record.status} r{record.runs} c{record.cause}")
    for name in ("done_valid", "abort", "watchdog", "window_open", "window_request", "partition_busy",
                 "quiesce_lost", "quiesce_timeout"):
        value = getattr(view, name)
        if value:
            words.append(f"{name}={value:#x}")
    for name in ("lock_lost", "lock_timeout", "clksel_timeout", "pop", "session_end", "session_done"):
        if getattr(view, name):
            words.append(name)
    words.append(f"level={view.rq_level}")
    return " ".join(words)


CONFIG_LAYOUT = rec.CONFIG_LAYOUT

# An LBIST slot reports its detail with the dump bits 95:88 at 0, the scheduler fills them in.
LBIST_SLOT_DETAIL = (1 << 88) - 1


def slot_detail(slot, detail):
    return detail & LBIST_SLOT_DETAIL if slot < rec.NUM_PARTITIONS else detail


def pack_config(**values):
    return CONFIG_LAYOUT.pack(**values)


FAIL_CAUSES = {
    rec.KIND_LBIST: (rec.CAUSE_MISMATCH, rec.CAUSE_CAPTURE_TIMEOUT),
    rec.KIND_MBIST: (rec.CAUSE_MISMATCH, rec.CAUSE_UNREPAIRABLE),
    rec.KIND_TRIM: (rec.CAUSE_TOLERANCE, rec.CAUSE_INVALID_WINDOW),
    rec.KIND_TRACE: (rec.CAUSE_LIMIT, rec.CAUSE_INVALID_WINDOW),
}


@dataclass
class Behaviour:
    """What a slot stand-in does with one run: complete after delay cycles with a result, or hang
    until aborted. watchdog fires the run's expiry that many cycles after the start, and
    late_watchdog that many cycles after its completion is raised (0 is the same cycle)."""

    status: int = rec.DONE_PASS
    cause: int = rec.CAUSE_NONE
    new_repair: int = 0
    detail: int = 0
    delay: int = 8
    hang: bool = False
    watchdog: int = None
    late_watchdog: int = None
    complete_at: int = None


def random_behaviour(rng, entry, run, hang=0.08, late=0.06, skipped=0.02):
    detail = rng.getrandbits(96)
    delay = rng.randint(3, 40)
    draw = rng.random()
    if draw < hang:
        return Behaviour(detail=detail, hang=True, watchdog=rng.randint(3, 50))
    draw = rng.random()
    if draw < 0.6:
        result = Behaviour(detail=detail, delay=delay)
    elif draw < 0.6 + skipped and entry.at_speed:
        result = Behaviour(rec.DONE_SKIPPED, rec.CAUSE_LOCK_TIMEOUT, detail=detail, delay=delay)
    else:
        cause = rng.choice(FAIL_CAUSES[entry.kind])
        repair = int(entry.kind == rec.KIND_MBIST and entry.fields["repair_enable"] and rng.random() < 0.4)
        result = Behaviour(rec.DONE_FAIL, cause, repair, detail, delay)
    if rng.random() < late:
        result.late_watchdog = rng.randint(0, 6)
    return result


def random_desc(rng, kind, target, weight, retry=0, offline=1, online=0, at_speed=None):
    common = dict(
        target=target if kind in (rec.KIND_LBIST, rec.KIND_MBIST) else 0,
        offline=offline,
        online=online,
        retry=retry,
        weight=weight,
        watchdog=rng.randint(1, 0xFFFF),
    )
    if kind == rec.KIND_LBIST:
        return rec.pack_desc(
            kind,
            seed=rng.getrandbits(64) | 1,
            patterns=rng.randint(1, 1 << 12),
            chain_length=rng.randint(1, 512),
            interval_log=rng.randint(3, 20),
            sig_base=rng.randint(0, 200),
            capture_first=rng.randint(0, 4),
            capture_count=rng.randint(0, 3),
            at_speed=rng.randint(0, 1) if at_speed is None else at_speed,
            **common,
        )
    if kind == rec.KIND_MBIST:
        first = rng.randint(0, 15)
        return rec.pack_desc(
            kind,
            program_start=rng.randint(0, 31),
            builtin=rng.randint(0, 1),
            first_macro=first,
            last_macro=rng.randint(first, 15),
            address_bits=12,
            column_bits=rng.randint(0, 4),
            fast_row=rng.randint(0, 1),
            background=rng.randint(0, 3),
            data_width=rng.randint(1, 144),
            read_latency=rng.randint(1, 3),
            repair_enable=rng.randint(0, 1),
            **common,
        )
    if kind == rec.KIND_TRIM:
        return rec.pack_desc(
            kind, target_count=1024, window=1024, reciprocal=4096, tolerance=5, **common
        )
    return rec.pack_desc(
        kind, osc_low=100, osc_high=2000, pll_low=100, pll_high=9000, window=1024, samples=3, **common
    )


class Standin:
    def __init__(self):
        self.state = "idle"
        self.entry = None
        self.token = None
        self.behaviour = None
        self.countdown = 0
        self.payload = 0


class Bench:
    def __init__(self, dut, seed, planner=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.planner = planner or (lambda bench, entry, run: random_behaviour(bench.rng, entry, run))
        self.t = 0
        self.tokens = 0
        self.slots = [Standin() for _ in range(rec.NUM_SLOTS)]
        self.watchdogs = []
        self.clock_events = []
        self.quiesce_plan = {}
        self.window_open = 0
        self.window_age = {}
        self.closing = 0
        self.release_countdown = None
        self.level = 0
        self.popper = None
        self.records = []
        self.model = None
        self.schedule = []
        self.budget = 0
        self.online_cmd = 0
        self.session_dones = 0
        self.last = None
        self.driven_done = None
        self.late_fired = []
        self.problems = []
        self.verdicts = []
        self.pending_quiesce_timeout = 0
        self.trace = []

    # setup
    async def reset(self, schedule, budget):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.schedule = list(schedule)
        self.budget = budget
        dut.i_rst_n.value = 0
        dut.i_config.value = pack_config(budget=budget)
        for name in ("i_online_cmd", "i_sched_write", "i_sched_write_index", "i_sched_write_desc", "i_boot_status",
                     "i_repair_ready", "i_done_valid", "i_done", "i_watchdog_expired", "i_lock_lost",
                     "i_lock_timeout", "i_clksel_timeout", "i_quiesce_lost", "i_quiesce_timeout", "i_capture_stuck",
                     "i_window_open", "i_release_done", "i_rq_level", "i_dump_pending", "i_dump_result"):
            getattr(dut, name).value = 0
        # the model has no dump unit, so no dump holds a completion or the session end
        dut.i_dump_end_clear.value = 1
        for _ in range(5):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

        # boot writes the schedule one entry a cycle, then reports done
        for index, desc in enumerate(schedule):
            await FallingEdge(dut.i_clk)
            dut.i_sched_write.value = 1
            dut.i_sched_write_index.value = index
            dut.i_sched_write_desc.value = desc
        await FallingEdge(dut.i_clk)
        dut.i_sched_write.value = 0
        dut.i_boot_status.value = BOOT_STATUS_FIELDS.pack(done=1, valid=1, entries=len(schedule))
        for _ in range(3):
            await FallingEdge(dut.i_clk)
            assert int(dut.o_session_state.value) != rec.SESSION_OFFLINE, "off-line session before repair ready"
        self.model = SchedModel(schedule, session_entries(schedule), budget, online=False, lag=LAG,
                                skip_latency=SKIP_LATENCY, clock_hold=CLOCK_HOLD)
        dut.i_repair_ready.value = 1

    # one clock cycle
    async def tick(self):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.t += 1
        if self.last is not None:
            self._apply(self.last)
        view = self._decide()
        self._drive(view)
        await ReadOnly()
        self._observe(view)
        if self.model is not None:
            verdict = self.model.step(view)
            if verdict is not None and not verdict.legal:
                self.verdicts.append((self.t, verdict))
        self.last = view
        self.trace.append(describe(view))

    def _apply(self, view):
        granted = view.done_valid & view.done_ready
        for slot in range(rec.NUM_SLOTS):
            if granted >> slot & 1:
                self.slots[slot].state = "idle"
        if view.start_valid:
            slot = view.start_valid.bit_length() - 1
            fields = rec.START_LAYOUT.unpack(view.start)
            entry = Entry.of(fields["entry"], fields["desc"])
            standin = self.slots[slot]
            self.tokens += 1
            standin.entry = fields["entry"]
            standin.token = self.tokens
            behaviour = self.planner(self, entry, fields["run"])
            standin.behaviour = behaviour
            standin.state = "hang" if behaviour.hang else "run"
            standin.countdown = behaviour.delay
            if behaviour.complete_at is not None:
                standin.countdown = max(1, behaviour.complete_at - self.t)
            standin.payload = rec.DONE_LAYOUT.pack(
                status=behaviour.status, cause=behaviour.cause, new_repair=behaviour.new_repair,
                detail=slot_detail(slot, behaviour.detail))
            if behaviour.watchdog is not None:
                self.watchdogs.append((view.cycle + behaviour.watchdog, slot, standin.token))
        for slot in range(rec.NUM_SLOTS):
            standin = self.slots[slot]
            if view.abort >> slot & 1 and standin.state in ("run", "hang"):
                standin.state = "abort"
                standin.countdown = self.rng.randint(1, 3)
                standin.payload = rec.DONE_LAYOUT.pack(status=rec.DONE_ABORTED,
                                                       detail=slot_detail(slot, self.rng.getrandbits(96)))
        if view.push_valid:
            self.level += 1
            self.records.append(rec.ResultRecord.unpack(view.push_record))
        if view.pop:
            self.level -= 1
        if view.session_end:
            self.window_open = 0
            self.closing = 0
            self.window_age = {}
            self.release_countdown = self.rng.randint(2, 8)
        if view.session_done:
            self.session_dones += 1

        # partition stand-ins answer window requests
        for partition in range(rec.NUM_PARTITIONS):
            if view.window_request >> partition & 1 and not self.window_open >> partition & 1:
                plan = self.quiesce_plan.get(partition)
                age = self.window_age.get(partition)
                if age is None:
                    age = self.window_age[partition] = [0, self.rng.randint(1, 6)]
                age[0] += 1
                if plan == "timeout":
                    if age[0] == age[1] + 8:
                        self.pending_quiesce_timeout |= 1 << partition
                elif age[0] >= age[1]:
                    self.window_open |= 1 << partition
            if self.closing >> partition & 1 and not view.partition_busy >> partition & 1:
                self.window_open &= ~(1 << partition)
                self.closing &= ~(1 << partition)

    def _decide(self):
        t = self.t
        view = Cycle(cycle=t)

        # watchdog expiries; a running stand-in then waits for its abort
        for when, slot, token in list(self.watchdogs):
            if when > t:
                continue
            self.watchdogs.remove((when, slot, token))
            standin = self.slots[slot]
            if standin.token != token or standin.state == "idle":
                continue
            view.watchdog |= 1 << slot
            if standin.state == "run":
                standin.state = "hang"
            elif standin.state == "done":
                self.late_fired.append((t, slot, standin.entry))

        # clock and quiesce events at moments when no affected entry waits for a retry or completes
        self._clock_events(view)
        self._quiesce_events(view)

        # stand-ins count down
        for slot, standin in enumerate(self.slots):
            if standin.state in ("run", "abort"):
                standin.countdown -= 1
                if standin.countdown <= 0:
                    standin.state = "done"
                    late = standin.behaviour.late_watchdog if standin.payload & 3 != rec.DONE_ABORTED else None
                    if late == 0:
                        view.watchdog |= 1 << slot
                        self.late_fired.append((t, slot, standin.entry))
                    elif late is not None:
                        self.watchdogs.append((t + late, slot, standin.token))
            if standin.state == "done":
                view.done_valid |= 1 << slot
                view.done[slot] = standin.payload

        # firmware pops the result queue
        view.pop = 0
        if self.popper is not None and self.level > 0 and self.popper(self):
            view.pop = 1

        if self.release_countdown is not None:
            self.release_countdown -= 1
            if self.release_countdown == 0:
                self.release_countdown = None
                view.release_done = 1
        view.window_open = self.window_open
        view.rq_level = self.level
        view.online_cmd = self.online_cmd
        self.online_cmd = 0
        return view

    def _clean(self, affected):
        """No affected entry waits for a retry, completes or starts right now."""
        model = self.model
        if model is None or int(self.dut.o_start_valid.value):
            return False
        for index, slot in model.waiting_retry.items():
            if affected(model.entry(index)):
                return False
        for slot, run in model.runs.items():
            if affected(model.entry(run.entry)):
                standin = self.slots[slot]
                if standin.state != "run" or run.started > self.t - 2:
                    return False
        return True

    def _clock_events(self, view):
        due = [event for event in self.clock_events if event[0] <= self.t]
        if not due:
            return
        when, name = due[0]
        if not self._clean(lambda entry: entry.at_speed):
            return
        self.clock_events.remove((when, name))
        setattr(view, name, 1)
        for slot, run in self.model.runs.items():
            if self.model.entry(run.entry).at_speed and self.slots[slot].state == "run":
                self.slots[slot].state = "hang"

    def _quiesce_events(self, view):
        view.quiesce_timeout = self.pending_quiesce_timeout
        self.pending_quiesce_timeout = 0
        for partition, plan in self.quiesce_plan.items():
            if plan == "before_retry" and self.window_open >> partition & 1:
                waiting = [index for index in self.model.waiting_retry
                           if self.model.entry(index).partition == partition]
                if waiting:
                    view.quiesce_lost |= 1 << partition
                    self.quiesce_plan[partition] = "lost"
                    self.closing |= 1 << partition
                continue
            if not isinstance(plan, tuple) or plan[0] != "loss":
                continue
            _, after = plan
            if not self.window_open >> partition & 1:
                continue
            running = [run for run in self.model.runs.values() if self.model.entry(run.entry).partition == partition]
            if after > 0:
                if running:
                    self.quiesce_plan[partition] = ("loss", after - 1)
                continue
            if not self._clean(lambda entry: entry.partition == partition):
                continue
            view.quiesce_lost |= 1 << partition
            self.quiesce_plan[partition] = "lost"
            self.closing |= 1 << partition
            for slot, run in self.model.runs.items():
                if self.model.entry(run.entry).partition == partition and self.slots[slot].state == "run":
                    self.slots[slot].state = "hang"

    def _drive(self, view):
        dut = self.dut
        dut.i_done_valid.value = view.done_valid
        done = 0
        for slot, payload in view.done.items():
            done |= payload << (slot * rec.DONE_W)
        if done != self.driven_done:
            dut.i_done.value = done
            self.driven_done = done
        dut.i_watchdog_expired.value = view.watchdog
        dut.i_lock_lost.value = view.lock_lost
        dut.i_lock_timeout.value = view.lock_timeout
        dut.i_clksel_timeout.value = view.clksel_timeout
        dut.i_quiesce_lost.value = view.quiesce_lost
        dut.i_quiesce_timeout.value = view.quiesce_timeout
        dut.i_window_open.value = view.window_open
        dut.i_release_done.value = view.release_done
        dut.i_rq_level.value = view.rq_level
        dut.i_online_cmd.value = view.online_cmd

    def _observe(self, view):
        dut = self.dut
        view.start_valid = int(dut.o_start_valid.value)
        if view.start_valid:
            view.start = int(dut.o_start.value)
        view.abort = int(dut.o_abort.value)
        view.done_ready = int(dut.o_done_ready.value)
        view.push_valid = int(dut.o_push_valid.value)
        if view.push_valid:
            view.push_record = int(dut.o_push_record.value)
        view.window_request = int(dut.o_window_request.value)
        view.partition_busy = int(dut.o_partition_busy.value)
        view.session_end = int(dut.o_session_end.value)
        view.session_done = int(dut.o_session_done.value)
        view.fault_events = int(dut.o_fault_events.value)

    # sessions
    async def run_session(self, limit=SESSION_LIMIT):
        dones = self.session_dones
        for _ in range(limit):
            await self.tick()
            if self.session_dones > dones:
                break
        else:
            self.problems.append(f"session did not end within {limit} cycles")
        model = self.model
        errors = model.finish()
        for note in model.notes:
            self.dut._log.info(note)
        tested, failed = model.partition_summary()
        seen_tested = int(self.dut.o_partition_tested.value)
        seen_failed = int(self.dut.o_partition_failed.value)
        if (seen_tested, seen_failed) != (tested, failed):
            errors.append(f"partitions tested {seen_tested:#x} failed {seen_failed:#x}, expected {tested:#x} "
                          f"and {failed:#x}")
        for t, verdict in self.verdicts:
            errors.append(f"cycle {t}: illegal dispatch, {verdict.expected} should have gone: {verdict.problems}")
        self.verdicts = []
        self.problems += errors
        self.model = None
        return model

    async def online_session(self, target, limit=SESSION_LIMIT):
        for _ in range(4):
            await self.tick()
        assert int(self.dut.o_session_state.value) == rec.SESSION_IDLE, "on-line start while not idle"
        self.model = SchedModel(self.schedule, session_entries(self.schedule, target), self.budget, online=True,
                                queue_level=self.level, lag=LAG, skip_latency=SKIP_LATENCY)
        self.online_cmd = 1 | target << 1
        model = await self.run_session(limit)
        assert int(self.dut.o_session_target.value) == target
        return model

    def check(self, name="sched"):
        if self.problems:
            TRACE_DIR.mkdir(parents=True, exist_ok=True)
            lines = [f"budget {self.budget}"]
            for index, desc in enumerate(self.schedule):
                entry = Entry.of(index, desc)
                lines.append(f"entry {index}: {rec.KIND_NAMES[entry.kind]} target {entry.fields['target']} weight "
                             f"{entry.weight} retry {int(entry.retry)} at_speed {int(entry.at_speed)} offline "
                             f"{entry.fields['offline']} online {entry.fields['online']}")
            (TRACE_DIR / f"{name}.trace").write_text("\n".join(lines + self.trace) + "\n")
        assert not self.problems, "\n".join(self.problems[:40])


async def start(dut):
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())


def random_schedule(rng, count, budget, partitions, online_share=0.3):
    schedule = []
    for _ in range(count):
        kind = rng.choices((rec.KIND_LBIST, rec.KIND_MBIST, rec.KIND_TRIM, rec.KIND_TRACE), (35, 45, 10, 10))[0]
        target = rng.choice(partitions)
        if rng.random() < 0.05:
            weight = rng.randint(budget + 1, min(255, budget + 20))
        else:
            weight = rng.randint(0, max(1, budget // 2))
        online = int(rng.random() < online_share)
        schedule.append(random_desc(rng, kind, target, weight, retry=int(rng.random() < 0.4), online=online))
    return schedule


def slow_popper(period):
    def popper(bench):
        return bench.t % period == 0
    return popper


@cocotb.test()
async def random_offline_sessions(dut):
    """Random off-line lists of up to 64 entries with random weights and budgets, random outcomes,
    watchdog expiries and completions meeting, followed by on-line sessions."""
    await start(dut)
    for seed in range(1, 9):
        rng = random.Random(seed)
        budget = rng.randint(6, 60)
        partitions = rng.sample(range(rec.NUM_PARTITIONS), rng.randint(3, 16))
        schedule = random_schedule(rng, rng.randint(8, 64), budget, partitions)
        bench = Bench(dut, seed)
        bench.popper = lambda bench: bench.rng.random() < 0.05
        await bench.reset(schedule, budget)
        await bench.run_session()
        for target in rng.sample(partitions, 2) + [rec.ONLINE_TARGET_CLOCK]:
            await bench.online_session(target)
        dut._log.info(f"seed {seed}: budget {budget}, {len(schedule)} entries, {len(bench.records)} records, "
                      f"{len(bench.late_fired)} expiries after completion, {bench.t} cycles")
        bench.check(f"random_offline_{seed}")


def aligned_behaviour(period):
    """Random outcomes whose completions are raised on multiples of period, so that they meet."""
    def planner(bench, entry, run):
        behaviour = random_behaviour(bench.rng, entry, run)
        if not behaviour.hang:
            behaviour.complete_at = -(-(bench.t + behaviour.delay) // period) * period
        return behaviour
    return planner


@cocotb.test()
async def completions_meeting(dut):
    """Completions raised together on every eighth cycle, with a slow queue drain."""
    await start(dut)
    for seed in range(11, 15):
        rng = random.Random(seed)
        budget = rng.randint(30, 120)
        schedule = random_schedule(rng, 64, budget, list(range(rec.NUM_PARTITIONS)), online_share=0.0)
        bench = Bench(dut, seed, aligned_behaviour(8))
        bench.popper = slow_popper(37)
        await bench.reset(schedule, budget)
        await bench.run_session()
        bench.check(f"completions_meeting_{seed}")


@cocotb.test()
async def dr2_expiry_behind_completions(dut):
    """DR-2: seventeen slots complete in one cycle and the watchdogs of the retried LBIST runs among
    them expire a few cycles later while their completions still wait. The MBIST watchdogs expire
    in the very cycle their completions are raised."""
    await start(dut)
    rng = random.Random(21)
    schedule = []
    for partition in range(8):
        schedule.append(random_desc(rng, rec.KIND_LBIST, partition, 3, retry=1, at_speed=0))
    for group in range(8, 16):
        schedule.append(random_desc(rng, rec.KIND_MBIST, group, 3))
    schedule.append(random_desc(rng, rec.KIND_TRIM, 0, 3))
    burst = 220

    def planner(bench, entry, run):
        if entry.kind == rec.KIND_LBIST and run == 0:
            return Behaviour(rec.DONE_FAIL, rec.CAUSE_MISMATCH, detail=rng.getrandbits(96), delay=4)
        behaviour = Behaviour(detail=rng.getrandbits(96), complete_at=burst)
        if entry.kind == rec.KIND_LBIST:
            behaviour.late_watchdog = 3
        elif entry.kind == rec.KIND_MBIST:
            behaviour.late_watchdog = 0
        return behaviour

    bench = Bench(dut, 21, planner)
    await bench.reset(schedule, 0xFFF)
    model = await bench.run_session()
    waiting = [entry for when, _, entry in bench.late_fired if when > burst]
    dut._log.info(f"expiries behind waiting completions: entries {waiting}")
    assert len(waiting) >= 4, "too few expiries met a waiting completion"
    assert len(bench.late_fired) - len(waiting) == 8, "the MBIST expiries did not meet their completions"
    for index in range(17):
        record = model.records[index][1]
        wanted = rec.STATUS_RETRIED if index < 8 else rec.STATUS_PASS
        assert record.status == wanted and record.cause == rec.CAUSE_NONE, record.describe()
    bench.check("dr2")


@cocotb.test()
async def dr7_queue_not_drained(dut):
    """DR-7: firmware leaves the off-line records in the queue, so the on-line session meets a
    nearly full queue with skips pending (over budget and after a timeout); pops then come slowly.
    Every entry must be recorded exactly once and the queue must never overflow."""
    await start(dut)
    rng = random.Random(31)
    budget = 10
    schedule = []
    for i in range(60):
        schedule.append(random_desc(rng, rng.choice((rec.KIND_LBIST, rec.KIND_MBIST)), i % 16, rng.randint(1, 5)))
    online = [
        (rec.KIND_MBIST, 2), (rec.KIND_LBIST, 40), (rec.KIND_LBIST, 2), (rec.KIND_MBIST, 30), (rec.KIND_MBIST, 2),
        (rec.KIND_LBIST, 50), (rec.KIND_LBIST, 2), (rec.KIND_MBIST, 2),
    ]
    for kind, weight in online:
        schedule.append(random_desc(rng, kind, 5, weight, offline=0, online=1))
    hang_entry = len(schedule)
    schedule.append(random_desc(rng, rec.KIND_LBIST, 6, 2, offline=0, online=1))
    for i in range(24):
        schedule.append(random_desc(rng, rng.choice((rec.KIND_LBIST, rec.KIND_MBIST)), 6, rng.choice((2, 60)),
                                    offline=0, online=1, retry=1))

    def planner(bench, entry, run):
        if entry.index == hang_entry:
            return Behaviour(hang=True, watchdog=30, detail=rng.getrandbits(96))
        return Behaviour(detail=rng.getrandbits(96), delay=rng.randint(3, 12))

    bench = Bench(dut, 31, planner)
    await bench.reset(schedule, budget)
    await bench.run_session()
    assert bench.level == 60
    for target in (5, 6):
        bench.popper = None
        stall_from = bench.t
        session = cocotb.start_soon(bench.online_session(target))
        while not session.done():
            await RisingEdge(dut.i_clk)
            if bench.level == rec.RQ_DEPTH and bench.popper is None:
                stall_from = bench.t
                bench.popper = slow_popper(41)
        await session
        assert bench.popper is not None, f"the queue never filled in the session of partition {target}"
        dut._log.info(f"partition {target}: queue full from cycle {stall_from}, session over at {bench.t}")
    skips = [r for r in bench.records if r.status == rec.STATUS_SKIPPED]
    assert any(r.cause == rec.CAUSE_OVER_BUDGET for r in skips)
    bench.check("dr7")
    assert any(r.cause == rec.CAUSE_TARGET_TIMED_OUT for r in skips)


@cocotb.test()
async def clock_aborts(dut):
    """Lock loss, lock timeout and clock-select timeout end the at-speed LBIST runs in flight,
    without a retry."""
    await start(dut)
    for seed in (41, 42, 43):
        rng = random.Random(seed)
        schedule = []
        for i in range(40):
            kind = rng.choice((rec.KIND_LBIST, rec.KIND_LBIST, rec.KIND_MBIST, rec.KIND_TRIM))
            schedule.append(random_desc(rng, kind, rng.randrange(16), rng.randint(1, 6), retry=1,
                                        at_speed=int(rng.random() < 0.7)))

        def planner(bench, entry, run, rng=rng):
            behaviour = random_behaviour(rng, entry, run, hang=0.03, late=0.0)
            behaviour.delay = rng.randint(20, 80)
            return behaviour

        bench = Bench(dut, seed, planner)
        names = ("lock_lost", "lock_timeout", "clksel_timeout")
        bench.clock_events = sorted((rng.randint(40, 600), rng.choice(names)) for _ in range(8))
        await bench.reset(schedule, 24)
        model = await bench.run_session()
        causes = {record.cause for _, record in model.records.values()}
        dut._log.info(f"seed {seed}: causes {sorted(causes)}")
        bench.check(f"clock_aborts_{seed}")
        assert causes & {rec.CAUSE_LOCK_LOSS, rec.CAUSE_LOCK_TIMEOUT, rec.CAUSE_CLKSEL_TIMEOUT}


@cocotb.test()
async def online_quiesce(dut):
    """On-line sessions whose quiesce times out or is lost in mid-test, and a session of the
    clock unit."""
    await start(dut)
    rng = random.Random(51)
    schedule = [random_desc(rng, rec.KIND_MBIST, 0, 2)]
    for partition in (3, 4, 7):
        for i in range(6):
            kind = rng.choice((rec.KIND_LBIST, rec.KIND_MBIST))
            schedule.append(random_desc(rng, kind, partition, rng.randint(1, 4), offline=0, online=1,
                                        retry=rng.randint(0, 1)))
    for kind in (rec.KIND_TRIM, rec.KIND_TRACE, rec.KIND_TRIM):
        schedule.append(random_desc(rng, kind, 0, 2, offline=0, online=1, retry=1))

    def planner(bench, entry, run):
        behaviour = random_behaviour(rng, entry, run, hang=0.0, late=0.0)
        behaviour.delay = rng.randint(10, 30)
        return behaviour

    bench = Bench(dut, 51, planner)
    await bench.reset(schedule, 8)
    await bench.run_session()
    bench.quiesce_plan = {3: "timeout"}
    model = await bench.online_session(3)
    assert all(r.cause == rec.CAUSE_QUIESCE_TIMEOUT for _, r in model.records.values())
    bench.quiesce_plan = {4: ("loss", 20)}
    model = await bench.online_session(4)
    assert any(r.cause == rec.CAUSE_QUIESCE_LOSS and r.runs for _, r in model.records.values())
    bench.quiesce_plan = {}
    await bench.online_session(7)
    await bench.online_session(rec.ONLINE_TARGET_CLOCK)
    bench.check("online_quiesce")


@cocotb.test()
async def quiesce_loss_before_retry(dut):
    """The partition loses its quiesce while a test waits for its second run: after a first MBIST
    run that allocated a new repair, and after a failing LBIST run with retry. The retry is
    dropped and the record carries the first run's detail."""
    await start(dut)
    rng = random.Random(61)
    schedule = [random_desc(rng, rec.KIND_MBIST, 0, 2)]
    plans = {5: (rec.KIND_MBIST, 0), 6: (rec.KIND_LBIST, 1)}
    for partition, (kind, retry) in plans.items():
        schedule.append(random_desc(rng, kind, partition, 2, offline=0, online=1, retry=retry, at_speed=0))
        for _ in range(3):
            schedule.append(random_desc(rng, rng.choice((rec.KIND_LBIST, rec.KIND_MBIST)), partition, 2,
                                        offline=0, online=1))

    def planner(bench, entry, run):
        detail = rng.getrandbits(96)
        if run == 0 and entry.partition in plans and entry.kind == plans[entry.partition][0]:
            return Behaviour(rec.DONE_FAIL, rec.CAUSE_MISMATCH, int(entry.kind == rec.KIND_MBIST), detail,
                             delay=rng.randint(5, 20))
        return Behaviour(detail=detail, delay=rng.randint(5, 20))

    bench = Bench(dut, 61, planner)
    await bench.reset(schedule, 8)
    await bench.run_session()
    for partition in plans:
        bench.quiesce_plan = {partition: "before_retry"}
        model = await bench.online_session(partition)
        assert bench.quiesce_plan[partition] == "lost", f"no quiesce loss on partition {partition}"
        records = [record for _, (_, record) in sorted(model.records.items())]
        first = records[0]
        assert (first.status, first.runs, first.cause) == (rec.STATUS_FAIL, 1, rec.CAUSE_QUIESCE_LOSS), \
            first.describe()
        assert all(r.status == rec.STATUS_SKIPPED and r.cause == rec.CAUSE_QUIESCE_LOSS for r in records[1:])
    bench.check("quiesce_loss_before_retry")
