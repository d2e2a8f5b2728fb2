from dataclasses import dataclass, field

from . import records as rec

WINDOW = 4
FAIRNESS = 4

# abort causes: record status and whether a retry may follow
ABORTS = {
    rec.CAUSE_WATCHDOG: (rec.STATUS_TIMEOUT, True),
    rec.CAUSE_LOCK_LOSS: (rec.STATUS_FAIL, False),
    rec.CAUSE_LOCK_TIMEOUT: (rec.STATUS_SKIPPED, False),
    rec.CAUSE_CLKSEL_TIMEOUT: (rec.STATUS_FAIL, False),
    rec.CAUSE_QUIESCE_LOSS: (rec.STATUS_FAIL, False),
}

TEST_SOURCES = {
    rec.KIND_LBIST: rec.FAULT_LBIST_FAIL,
    rec.KIND_MBIST: rec.FAULT_MBIST_FAIL,
    rec.KIND_TRIM: rec.FAULT_OSC_FAIL,
    rec.KIND_TRACE: rec.FAULT_OSC_FAIL,
}
TEST_SOURCE_MASK = 0x3F


def skip_reason(parity_error=False, target_timed_out=False, capture_stuck=False, quiesce=None, over_budget=False):
    """Cause of a skip from every reason an entry meets, None when it is not skipped. The first
    reason of the list wins; quiesce is the quiesce cause of the partition, or None."""
    if parity_error:
        return rec.CAUSE_NONE
    if target_timed_out:
        return rec.CAUSE_TARGET_TIMED_OUT
    if capture_stuck:
        return rec.CAUSE_CAPTURE_STUCK
    if quiesce is not None:
        return quiesce
    if over_budget:
        return rec.CAUSE_OVER_BUDGET
    return None


def capture_stuck(entry, stuck):
    """Whether an entry meets a stuck capture channel: an LBIST of a partition in the stuck mask."""
    return entry.kind == rec.KIND_LBIST and bool(stuck >> entry.partition & 1)


@dataclass
class Entry:
    index: int
    desc: int
    fields: dict

    @classmethod
    def of(cls, index, desc):
        return cls(index, desc, rec.unpack_desc(desc))

    @property
    def kind(self):
        return self.fields["kind"]

    @property
    def weight(self):
        return self.fields["weight"]

    @property
    def retry(self):
        return bool(self.fields["retry"])

    @property
    def at_speed(self):
        return self.kind == rec.KIND_LBIST and bool(self.fields["at_speed"])

    @property
    def partition(self):
        return self.fields["target"] if self.kind in (rec.KIND_LBIST, rec.KIND_MBIST) else None

    @property
    def target_key(self):
        return "osc" if self.partition is None else self.partition

    @property
    def record_target(self):
        return 0 if self.partition is None else self.partition

    def slots(self, engines=rec.NUM_ENGINES):
        if self.kind == rec.KIND_LBIST:
            return [rec.SLOT_LBIST_BASE + self.partition]
        if self.kind == rec.KIND_MBIST:
            return [rec.SLOT_ENGINE_BASE + e for e in range(engines)]
        return [rec.SLOT_OSC]


def session_entries(schedule, online_target=None):
    """Indexes of a session's entries in list order: off-line when online_target is None."""
    chosen = []
    for index, desc in enumerate(schedule):
        entry = Entry.of(index, desc)
        if online_target is None:
            if entry.fields["offline"]:
                chosen.append(index)
        elif entry.fields["online"]:
            if online_target == rec.ONLINE_TARGET_CLOCK and entry.partition is None:
                chosen.append(index)
            elif entry.partition is not None and entry.partition == online_target:
                chosen.append(index)
    return chosen


@dataclass
class Run:
    entry: int
    slot: int
    number: int
    started: int
    abort: int = None
    abort_cycle: int = None
    requested: bool = False
    ignored: list = field(default_factory=list)
    valid_since: int = None


@dataclass
class Cycle:
    """Port values of one cycle: inputs as driven and outputs as settled before the clock edge."""

    cycle: int
    start_valid: int = 0
    start: int = 0
    abort: int = 0
    done_valid: int = 0
    done_ready: int = 0
    done: dict = field(default_factory=dict)
    push_valid: int = 0
    push_record: int = 0
    watchdog: int = 0
    lock_lost: int = 0
    lock_timeout: int = 0
    clksel_timeout: int = 0
    quiesce_lost: int = 0
    quiesce_timeout: int = 0
    window_open: int = 0
    partition_busy: int = 0
    rq_level: int = 0
    pop: int = 0
    fault_events: int = 0
    window_request: int = 0
    release_done: int = 0
    online_cmd: int = 0
    session_end: int = 0
    session_done: int = 0
    capture_stuck: int = 0


@dataclass
class Verdict:
    legal: bool
    expected: int
    problems: list


class SchedModel:
    """Scheduler reference for one session.

    The testbench hands over every cycle's port values with step(). Starts, completions, aborts,
    pushes and the queue are checked as they happen; the ordering rules are checked again by
    finish() once every skip record is known, because a skip is seen only at its push.

    A test holds its slot, partition and weight from its start until its last completion is taken,
    and the safety checks use exactly that. For the ordering checks a test counts as running until
    its record is pushed, and lag bounds how long the scheduler may then take to see the freed
    slot, partition or weight, or an opened window. A skip is seen at its push, which may follow its
    dispatch by up to skip_latency cycles, where a start is seen in its dispatch cycle.

    With clock_hold an at-speed LBIST is not eligible while a test aborted by a lock loss, lock
    timeout or clock-select timeout waits for its record.

    A retry whose partition had a quiesce timeout or loss before it started is dropped. The entry
    then ends with one run, status fail, the quiesce cause and the first run's detail.

    An LBIST run that ends after its partition's capture channel has stuck, or with cause capture
    timeout, is never retried. The channels stay stuck until the next cold reset: stuck holds the
    partitions stuck before the session and capture_stuck those that the scheduler sees stuck in
    a cycle. Every LBIST entry on a stuck partition is skipped with cause capture stuck."""

    def __init__(self, schedule, entries, budget, online=False, queue_level=0, engines=rec.NUM_ENGINES, lag=4,
                 skip_latency=4, rq_depth=rec.RQ_DEPTH, clock_hold=True, stuck=0):
        self.schedule = [Entry.of(i, desc) for i, desc in enumerate(schedule)]
        self.order = list(entries)
        self.position = {index: i for i, index in enumerate(self.order)}
        self.budget = budget
        self.online = int(online)
        self.engines = engines
        self.lag = lag
        self.skip_latency = skip_latency
        self.rq_depth = rq_depth
        self.level = queue_level
        self.clock_hold = clock_hold
        self.clock_aborted = set()
        self.stuck = stuck

        self.pending = list(self.order)
        self.starts = {}
        self.skips = {}
        self.runs = {}
        self.waiting_retry = {}
        self.first_details = {}
        self.holding = {}
        self.releasing = {}
        self.ended = {}
        self.notes = []
        self.freed = {}
        self.expected = {}
        self.records = {}
        self.unrecorded = set()
        self.marks = {}
        self.held_weight = 0
        self.idle_cycles = set()
        self.eligible = {}
        self.window_open = 0
        self.last_window_open = 0
        self.last_dispatch = None
        self.last_grant = None
        self.events = {}
        self.errors = []
        self.session_ended = None
        self.room = {}
        self.weights = {}
        self.passed = {index: 0 for index in self.order}
        self.ready = {}
        self.now = -1

    # helpers
    def error(self, text):
        self.errors.append(f"cycle {self.now}: {text}")

    def entry(self, index):
        return self.schedule[index]

    def expected_record(self, index, status, runs, cause, detail):
        entry = self.entry(index)
        return rec.ResultRecord(
            entry=index,
            kind=entry.kind,
            target=entry.record_target,
            status=status,
            runs=runs,
            cause=cause,
            online=self.online,
            detail=detail,
        )

    def slot_busy(self, slot):
        return slot in self.holding

    def partition_busy(self, partition):
        return any(self.entry(index).partition == partition for index in self.holding.values())

    def occupied(self):
        """Slots of the tests that run or whose record is not pushed yet."""
        return {**self.holding, **self.releasing}

    def occupied_weight(self):
        return self.held_weight + sum(self.entry(index).weight for index in self.releasing.values())

    def skip_cause(self, entry):
        """Cause of a skip for a reason other than the budget, None if there is none."""
        quiesce = None
        if entry.partition is not None:
            part = self.marks.get(entry.partition, {})
            if "quiesce_timeout" in part:
                quiesce = rec.CAUSE_QUIESCE_TIMEOUT
            elif "quiesce_lost" in part:
                quiesce = rec.CAUSE_QUIESCE_LOSS
        return skip_reason(
            target_timed_out="timed_out" in self.marks.get(entry.target_key, {}),
            capture_stuck=capture_stuck(entry, self.stuck),
            quiesce=quiesce,
        )

    def start_eligible(self, entry):
        if self.skip_cause(entry) is not None:
            return False
        if self.clock_hold and entry.at_speed and self.clock_aborted:
            return False
        occupied = self.occupied()
        if all(slot in occupied for slot in entry.slots(self.engines)):
            return False
        if entry.partition is not None:
            if any(self.entry(index).partition == entry.partition for index in occupied.values()):
                return False
            if not self.window_open >> entry.partition & 1:
                return False
        return self.occupied_weight() + entry.weight <= self.budget

    def skip_eligible(self, entry):
        if self.skip_cause(entry) is not None:
            return True
        return entry.weight > self.budget and not self.occupied()

    def expected_entry(self):
        """The entry that should go now: the oldest eligible one of the window."""
        for index in self.pending[:WINDOW]:
            entry = self.entry(index)
            if self.start_eligible(entry) or self.skip_eligible(entry):
                return index
            if self.passed[index] >= FAIRNESS:
                break
        return None

    def outstanding(self):
        return len(self.unrecorded)

    # per cycle
    def step(self, view):
        self.now = t = view.cycle
        self.stuck |= view.capture_stuck
        self.window_open = view.window_open
        self.level = view.rq_level
        if not self.holding:
            self.idle_cycles.add(t)
        self.eligible[t] = frozenset(
            index
            for index in self.pending[: WINDOW + self.skip_latency]
            if self.start_eligible(self.entry(index)) or self.skip_eligible(self.entry(index))
        )

        self.room[t] = self.level + self.outstanding() < self.rq_depth
        self.weights[t] = self.occupied_weight()
        candidates = []
        for index in self.pending[:WINDOW]:
            candidates.append(index)
            if self.passed[index] >= FAIRNESS:
                break
        self.ready[t] = any(index in self.eligible[t] for index in candidates)

        self._events(view)
        verdict = None
        if view.start_valid:
            verdict = self._start(view)
        self._aborts(view)
        self._completions(view)
        if view.push_valid:
            self._push(view)
        wanted = self.events.get(t, 0)
        if view.fault_events & TEST_SOURCE_MASK != wanted:
            self.error(f"test fault events {view.fault_events & TEST_SOURCE_MASK:#x}, expected {wanted:#x}")
        self._busy(view)
        if view.session_end and self.session_ended is None:
            self._session_end(view)
        self.last_window_open = view.window_open
        return verdict

    def _events(self, view):
        t = view.cycle
        reasons = []
        for slot in range(rec.NUM_SLOTS):
            if view.watchdog >> slot & 1:
                reasons.append((slot, rec.CAUSE_WATCHDOG))
        for slot, index in self.holding.items():
            entry = self.entry(index)
            if entry.at_speed:
                if view.lock_lost:
                    reasons.append((slot, rec.CAUSE_LOCK_LOSS))
                if view.lock_timeout:
                    reasons.append((slot, rec.CAUSE_LOCK_TIMEOUT))
                if view.clksel_timeout:
                    reasons.append((slot, rec.CAUSE_CLKSEL_TIMEOUT))
            if entry.partition is not None and view.quiesce_lost >> entry.partition & 1:
                reasons.append((slot, rec.CAUSE_QUIESCE_LOSS))
        for slot, cause in reasons:
            run = self.runs.get(slot)
            if run is None or run.started >= t:
                if cause == rec.CAUSE_WATCHDOG:
                    self.error(f"watchdog expiry of slot {slot}, which has no run")
                continue
            if view.done_valid >> slot & 1:
                run.ignored.append(cause)
            elif run.abort is None:
                run.abort = cause
                run.abort_cycle = t
                if cause in (rec.CAUSE_LOCK_LOSS, rec.CAUSE_LOCK_TIMEOUT, rec.CAUSE_CLKSEL_TIMEOUT):
                    self.clock_aborted.add(run.entry)
        for partition in range(rec.NUM_PARTITIONS):
            if view.quiesce_timeout >> partition & 1:
                self.marks.setdefault(partition, {}).setdefault("quiesce_timeout", t)
            if view.quiesce_lost >> partition & 1:
                self.marks.setdefault(partition, {}).setdefault("quiesce_lost", t)

    def _start(self, view):
        t = view.cycle
        problems = []
        if view.start_valid & (view.start_valid - 1):
            self.error(f"start_valid {view.start_valid:#x} is not one-hot")
        slot = view.start_valid.bit_length() - 1
        fields = rec.START_LAYOUT.unpack(view.start)
        index = fields["entry"]
        expected = self.expected_entry()
        if index not in self.position:
            problems.append(f"entry {index} is not in the session")
            return self._verdict(problems, expected)
        entry = self.entry(index)
        if fields["desc"] != entry.desc:
            problems.append(f"entry {index}: descriptor {fields['desc']:#x} differs from the schedule")
        if fields["online"] != self.online:
            problems.append(f"entry {index}: online flag {fields['online']}")

        if fields["run"] == 1:
            if self.waiting_retry.get(index) != slot:
                problems.append(f"entry {index}: second run on slot {slot} not asked for")
            else:
                del self.waiting_retry[index]
                self.runs[slot] = Run(index, slot, 1, t)
            return self._verdict(problems, expected)

        if index not in self.pending:
            problems.append(f"entry {index} dispatched again")
            return self._verdict(problems, expected)
        if slot not in entry.slots(self.engines):
            problems.append(f"entry {index} ({rec.KIND_NAMES[entry.kind]}) started on slot {slot}")
        if self.slot_busy(slot):
            problems.append(f"entry {index} started on busy slot {slot} (entry {self.holding[slot]})")
        if entry.kind == rec.KIND_MBIST:
            for lower in range(rec.SLOT_ENGINE_BASE, slot):
                if lower not in self.occupied() and t - self.freed.get(lower, -1 << 30) > self.lag:
                    problems.append(f"entry {index} took engine {slot - rec.SLOT_ENGINE_BASE} while engine "
                                    f"{lower - rec.SLOT_ENGINE_BASE} was free")
                    break
        if entry.partition is not None:
            if self.partition_busy(entry.partition):
                problems.append(f"entry {index} started while partition {entry.partition} runs a test")
            if not self.last_window_open >> entry.partition & 1:
                problems.append(f"entry {index} started with the window of partition {entry.partition} closed")
        if self.held_weight + entry.weight > self.budget:
            problems.append(f"entry {index}: running weight {self.held_weight} + {entry.weight} exceeds budget {self.budget}")
        cause = self.skip_cause(entry)
        if cause is not None:
            problems.append(f"entry {index} started although it must be skipped (cause {cause})")
        if self.level + self.outstanding() + 1 > self.rq_depth:
            problems.append(f"entry {index} started without a free queue reservation "
                            f"(level {self.level}, outstanding {self.outstanding()})")
        if self.last_dispatch is not None and t - self.last_dispatch < 2:
            problems.append(f"entry {index} dispatched one cycle after the previous dispatch")

        self._dispatched(index)
        self.starts[index] = t
        self.last_dispatch = t
        self.unrecorded.add(index)
        self.holding[slot] = index
        self.held_weight += entry.weight
        self.runs[slot] = Run(index, slot, 0, t)
        return self._verdict(problems, expected)

    def _dispatched(self, index):
        self.pending.remove(index)
        for other in self.pending:
            if self.position[other] < self.position[index]:
                self.passed[other] += 1

    def _verdict(self, problems, expected):
        for problem in problems:
            self.error(problem)
        return Verdict(not problems, expected, problems)

    def _aborts(self, view):
        for slot in range(rec.NUM_SLOTS):
            if not view.abort >> slot & 1:
                continue
            run = self.runs.get(slot)
            ended = self.ended.get(slot)
            if run is None and ended is not None and view.cycle - ended[0] <= 3:
                # a request that crosses the completion reaches an idle slot, which ignores it
                self.notes.append(f"cycle {view.cycle}: abort of slot {slot} {view.cycle - ended[0]} cycles after "
                                  f"the completion of entry {ended[1].entry} was taken")
            elif run is None:
                self.error(f"abort of slot {slot}, which has no run")
            elif run.abort is None and not run.ignored:
                self.error(f"abort of slot {slot} (entry {run.entry}) without a reason")
            else:
                run.requested = True

    def _completions(self, view):
        t = view.cycle
        for slot, run in self.runs.items():
            if view.done_valid >> slot & 1:
                if run.valid_since is None:
                    run.valid_since = t
            if run.abort is not None and not run.requested and t - run.abort_cycle > 16:
                self.error(f"slot {slot} (entry {run.entry}) has no abort {t - run.abort_cycle} cycles after "
                           f"its abort cause {run.abort}")
                run.requested = True
        granted = view.done_valid & view.done_ready
        if not granted:
            return
        if granted & (granted - 1):
            self.error(f"completions {granted:#x} taken in one cycle")
        slot = granted.bit_length() - 1
        self._round_robin(slot, view)
        run = self.runs.pop(slot, None)
        if run is None:
            self.error(f"completion of slot {slot}, which has no run")
            return
        self.ended[slot] = (t, run)
        done = rec.DONE_LAYOUT.unpack(view.done[slot])
        entry = self.entry(run.entry)
        if done["status"] == rec.DONE_ABORTED:
            if run.abort is None:
                self.error(f"entry {run.entry}: slot {slot} completed as aborted without an abort cause")
                cause = rec.CAUSE_NONE
                status, retry = rec.STATUS_FAIL, False
            else:
                cause = run.abort
                status, retry = ABORTS[cause]
        else:
            cause = done["cause"]
            status = {rec.DONE_PASS: rec.STATUS_PASS, rec.DONE_FAIL: rec.STATUS_FAIL,
                      rec.DONE_SKIPPED: rec.STATUS_SKIPPED}[done["status"]]
            retry = status == rec.STATUS_FAIL
            # a capture timeout ends an aborted run whose capture handshake never finished
            if run.abort is not None and cause != rec.CAUSE_CAPTURE_TIMEOUT:
                self.error(f"entry {run.entry}: slot {slot} completed with status {done['status']} after abort "
                           f"cause {run.abort} (the stand-in never does this)")

        # a stuck channel is not run again, whatever ended the run
        if entry.kind == rec.KIND_LBIST and (self.stuck >> entry.partition & 1 or cause == rec.CAUSE_CAPTURE_TIMEOUT):
            retry = False

        again = run.number == 0 and (
            (retry and status in (rec.STATUS_FAIL, rec.STATUS_TIMEOUT) and entry.retry)
            or (entry.kind == rec.KIND_MBIST and done["new_repair"] and done["status"] != rec.DONE_ABORTED)
        )
        if again:
            self.waiting_retry[run.entry] = slot
            self.first_details[run.entry] = done["detail"]
            return

        if status == rec.STATUS_PASS and run.number == 1:
            status = rec.STATUS_RETRIED
        if status == rec.STATUS_TIMEOUT:
            self.marks.setdefault(entry.target_key, {}).setdefault("timed_out", t)
        self.expected[run.entry] = self.expected_record(run.entry, status, run.number + 1, cause, done["detail"])
        del self.holding[slot]
        self.held_weight -= entry.weight
        self.releasing[slot] = run.entry

    def _round_robin(self, slot, view):
        t = view.cycle
        if self.last_grant is not None:
            previous, when = self.last_grant
            span = (slot - previous - 1) % rec.NUM_SLOTS
            for step in range(span):
                other = (previous + 1 + step) % rec.NUM_SLOTS
                run = self.runs.get(other)
                if run is not None and run.valid_since is not None and run.valid_since < when:
                    self.error(f"completion of slot {slot} taken before slot {other}, which waited since cycle "
                               f"{run.valid_since} (round robin from slot {previous})")
        self.last_grant = (slot, t)

    def _push(self, view):
        t = view.cycle
        record = rec.ResultRecord.unpack(view.push_record)
        full = self.level + 1 - view.pop > self.rq_depth
        if full:
            self.error(f"push of entry {record.entry} into a full queue (level {self.level})")
        index = record.entry
        if index not in self.position:
            self.error(f"record for entry {index}, which is not in the session: {record.describe()}")
            return
        if index in self.records:
            self.error(f"second record for entry {index}: {record.describe()}")
            return
        self.records[index] = (t, record)
        source = TEST_SOURCES[record.kind]
        if record.status == rec.STATUS_FAIL:
            self.events[t] = 1 << source
        elif record.status == rec.STATUS_TIMEOUT:
            self.events[t] = 1 << (source + 1)

        if record.runs == 0:
            self._skip(t, record)
            return
        wanted = self.expected.pop(index, None)
        if wanted is None and index in self.waiting_retry:
            wanted = self._dropped_retry(index, record)
        if wanted is None:
            self.error(f"record for entry {index} before its last run completed: {record.describe()}")
            return
        self.unrecorded.discard(index)
        self.clock_aborted.discard(index)
        for slot, held in list(self.releasing.items()):
            if held == index:
                del self.releasing[slot]
                self.freed[slot] = t
        if record != wanted:
            self.error(f"record mismatch: seen {record.describe()}, expected {wanted.describe()}")

    def quiesce_cause(self, partition):
        """Cause of a quiesce mark: the first event, a loss when both came in the same cycle."""
        marks = self.marks.get(partition, {})
        lost = marks.get("quiesce_lost")
        timeout = marks.get("quiesce_timeout")
        if lost is None and timeout is None:
            return None
        if lost is not None and (timeout is None or lost <= timeout):
            return rec.CAUSE_QUIESCE_LOSS
        return rec.CAUSE_QUIESCE_TIMEOUT

    def _dropped_retry(self, index, record):
        """Expected record of a retry that cannot start, or None when nothing stops the retry."""
        entry = self.entry(index)
        cause = None if entry.partition is None else self.quiesce_cause(entry.partition)
        if cause is None:
            return None
        slot = self.waiting_retry.pop(index)
        del self.holding[slot]
        self.held_weight -= entry.weight
        self.releasing[slot] = index
        return self.expected_record(index, rec.STATUS_FAIL, 1, cause, self.first_details.pop(index))

    def _skip(self, t, record):
        index = record.entry
        entry = self.entry(index)
        if index not in self.pending:
            self.error(f"skip record for entry {index}, which was dispatched before: {record.describe()}")
            return
        earliest = t - self.skip_latency
        cause = self.skip_cause(entry)
        if cause is None and entry.weight > self.budget:
            if any(c in self.idle_cycles for c in range(earliest, t + 1)):
                cause = rec.CAUSE_OVER_BUDGET
            else:
                self.error(f"entry {index} skipped for its weight while tests were running")
                cause = rec.CAUSE_OVER_BUDGET
        if cause is None:
            self.error(f"entry {index} skipped without a reason: {record.describe()}")
            cause = record.cause
        wanted = self.expected_record(index, rec.STATUS_SKIPPED, 0, cause, 0)
        if record != wanted:
            self.error(f"skip record mismatch: seen {record.describe()}, expected {wanted.describe()}")
        if self.level + self.outstanding() + 1 > self.rq_depth:
            self.error(f"entry {index} skipped without a free queue reservation (level {self.level})")
        self._dispatched(index)
        self.skips[index] = t

    def _busy(self, view):
        t = view.cycle
        for slot, index in self.holding.items():
            partition = self.entry(index).partition
            started = self.starts[index]
            if partition is not None and t >= started + 2 and not view.partition_busy >> partition & 1:
                self.error(f"partition {partition} not busy while entry {index} holds slot {slot}")

    def _session_end(self, view):
        self.session_ended = view.cycle
        if self.pending or self.holding or self.expected:
            self.error(f"session end with entries {self.pending} pending, slots {sorted(self.holding)} held "
                       f"and records {sorted(self.expected)} unpushed")

    def partition_summary(self):
        """Partitions tested in the session, and those with a failed or timed-out record."""
        tested = 0
        failed = 0
        for index, (_, record) in self.records.items():
            partition = self.entry(index).partition
            if partition is None or record.runs == 0:
                continue
            tested |= 1 << partition
            if record.status in (rec.STATUS_FAIL, rec.STATUS_TIMEOUT):
                failed |= 1 << partition
        return tested, failed

    # ordering, once every dispatch is known
    def _dispatches(self):
        items = [(index, "start", t) for index, t in self.starts.items()]
        items += [(index, "skip", t) for index, t in self.skips.items()]
        return items

    def _before(self, first, second):
        """Whether dispatch first certainly came before dispatch second."""
        _, kind_a, time_a = first
        _, kind_b, time_b = second
        k = self.skip_latency
        if kind_a == "start" and kind_b == "start":
            return time_a < time_b
        if kind_a == "skip" and kind_b == "start":
            return time_a < time_b
        if kind_a == "start" and kind_b == "skip":
            return time_a < time_b - k
        return time_a < time_b

    def ordering_errors(self):
        errors = []
        dispatches = self._dispatches()
        by_position = sorted(dispatches, key=lambda item: self.position[item[0]])
        for i, item in enumerate(by_position):
            older = by_position[:i]
            younger = by_position[i + 1 :]

            # window of the four oldest undispatched entries
            later_older = [other for other in older if self._before(item, other)]
            later_older += [(index, "never", None) for index in self.order
                            if self.position[index] < self.position[item[0]] and index in self.pending]
            if len(later_older) >= WINDOW:
                errors.append(
                    f"entry {item[0]} ({item[1]} at {item[2]}) dispatched while {len(later_older)} older entries "
                    f"waited: {[other[0] for other in later_older]}"
                )

            # fairness count
            passed = [other for other in younger if self._before(other, item)]
            if len(passed) > FAIRNESS:
                errors.append(
                    f"entry {item[0]} ({item[1]} at {item[2]}) passed over by {len(passed)} younger entries: "
                    f"{[other[0] for other in passed]}"
                )

            # oldest eligible
            if item[1] == "start":
                span = range(item[2] - self.lag, item[2] + 1)
            else:
                span = range(item[2] - self.skip_latency - self.lag, item[2] + 1)
            for other in later_older:
                if all(other[0] in self.eligible.get(c, ()) for c in span):
                    errors.append(
                        f"entry {item[0]} ({item[1]} at {item[2]}) dispatched while older entry {other[0]} was "
                        f"eligible from cycle {span.start} (running weights {[self.weights.get(c) for c in span]}, "
                        f"budget {self.budget}); entry {other[0]} should have gone"
                    )
                    break
        # a start next to a skip's every possible dispatch cycle
        for skipped, pushed in self.skips.items():
            for started, t in self.starts.items():
                if all(abs(t - d) < 2 for d in range(pushed - self.skip_latency, pushed + 1)):
                    errors.append(f"entry {started} started at {t} next to the skip of entry {skipped} pushed at "
                                  f"{pushed}")
        for index in self.order:
            if index not in self.starts and index not in self.skips:
                errors.append(f"entry {index} was never dispatched")
                passed = [item for item in dispatches if self.position[item[0]] > self.position[index]]
                if len(passed) > FAIRNESS:
                    errors.append(f"entry {index} passed over by {len(passed)} younger entries: "
                                  f"{[item[0] for item in passed]}")
        return errors

    def stall_errors(self, limit=2 * rec.MAX_ENTRIES):
        """An entry eligible for limit cycles, with a reservation free, while nothing was dispatched."""
        errors = []
        dispatched = set()
        for t in self.starts.values():
            dispatched.add(t)
        for t in self.skips.values():
            dispatched.update(range(t - self.skip_latency, t + 1))
        waiting = 0
        for c in sorted(self.eligible):
            if self.ready[c] and self.room.get(c) and c not in dispatched:
                waiting += 1
                if waiting == limit:
                    errors.append(f"cycle {c}: entries {sorted(self.eligible[c])} eligible for {limit} cycles "
                                  f"and nothing dispatched")
            else:
                waiting = 0
        return errors

    def finish(self):
        """Every error of the session, the ordering checks included."""
        errors = list(self.errors)
        errors += self.ordering_errors()
        errors += self.stall_errors()
        if self.session_ended is None:
            errors.append("the session never ended")
        for index in self.order:
            if index not in self.records:
                errors.append(f"entry {index} has no record")
        return errors
