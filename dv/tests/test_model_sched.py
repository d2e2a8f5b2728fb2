from model import records as rec
from model import sched
from model.sched import Cycle, SchedModel, session_entries

ALL_OPEN = (1 << rec.NUM_PARTITIONS) - 1


def lbist(target, weight=1, retry=0, **fields):
    return rec.pack_desc(rec.KIND_LBIST, target=target, offline=1, weight=weight, retry=retry, watchdog=1, **fields)


def mbist(target, weight=1, retry=0):
    return rec.pack_desc(rec.KIND_MBIST, target=target, offline=1, weight=weight, retry=retry, watchdog=1)


def start(schedule, entry, slot, run=0):
    return {"start_valid": 1 << slot, "start": rec.START_LAYOUT.pack(desc=schedule[entry], entry=entry, run=run)}


def done(slot, status=rec.DONE_PASS, cause=0, detail=0, new_repair=0):
    word = rec.DONE_LAYOUT.pack(status=status, cause=cause, detail=detail, new_repair=new_repair)
    return {"done_valid": 1 << slot, "done_ready": 1 << slot, "done": {slot: word}}


def push(record, **extra):
    return {"push_valid": 1, "push_record": record.pack(), **extra}


def record(schedule, entry, status, runs, cause=0, detail=0):
    fields = rec.unpack_desc(schedule[entry])
    return rec.ResultRecord(entry=entry, kind=fields["kind"], target=fields["target"], status=status, runs=runs,
                            cause=cause, online=0, detail=detail)


def events(status):
    source = {rec.STATUS_FAIL: 0, rec.STATUS_TIMEOUT: 1}.get(status)
    return {} if source is None else {"fault_events": 1 << source}


def run(schedule, budget, steps, length=None, level=0, window_open=ALL_OPEN, **options):
    """Feeds a trace to a model; steps maps a cycle to its port values. The queue level follows
    the pushes and pops."""
    model = SchedModel(schedule, session_entries(schedule), budget, queue_level=level, **options)
    length = length or max(steps) + 2
    for t in range(length):
        values = dict(steps.get(t, {}))
        merged = {}
        for key, value in values.items():
            merged[key] = value
        view = Cycle(cycle=t, window_open=window_open, rq_level=level, partition_busy=ALL_OPEN, **merged)
        model.step(view)
        level += view.push_valid - view.pop
    return model


def combine(*parts):
    merged = {}
    for part in parts:
        for key, value in part.items():
            if key == "done":
                merged.setdefault("done", {}).update(value)
            elif key in merged and isinstance(value, int):
                merged[key] |= value
            else:
                merged[key] = value
    return merged


def two_tests():
    return [lbist(0, weight=2), lbist(1, weight=2)]


def legal_steps(schedule):
    return {
        2: start(schedule, 0, 0),
        4: start(schedule, 1, 1),
        9: done(0, detail=5),
        10: done(1, status=rec.DONE_FAIL, cause=rec.CAUSE_MISMATCH, detail=6),
        11: combine(push(record(schedule, 0, rec.STATUS_PASS, 1, detail=5)), {"session_end": 0}),
        12: combine(push(record(schedule, 1, rec.STATUS_FAIL, 1, rec.CAUSE_MISMATCH, 6)), events(rec.STATUS_FAIL)),
        14: {"session_end": 1},
    }


def test_legal_trace_passes():
    schedule = two_tests()
    model = run(schedule, 4, legal_steps(schedule))
    assert model.finish() == []
    assert model.partition_summary() == (0b11, 0b10)


def test_wrong_record_fields_are_caught():
    schedule = two_tests()
    steps = legal_steps(schedule)
    steps[12] = combine(push(record(schedule, 1, rec.STATUS_FAIL, 1, rec.CAUSE_WATCHDOG, 6)),
                        events(rec.STATUS_FAIL))
    errors = run(schedule, 4, steps).finish()
    assert any("record mismatch" in error for error in errors)


def test_missing_fault_event_is_caught():
    schedule = two_tests()
    steps = legal_steps(schedule)
    steps[12] = push(record(schedule, 1, rec.STATUS_FAIL, 1, rec.CAUSE_MISMATCH, 6))
    errors = run(schedule, 4, steps).finish()
    assert any("fault events" in error for error in errors)


def test_budget_and_exclusion():
    schedule = [lbist(0, weight=3), mbist(0, weight=1), lbist(2, weight=2)]
    steps = {2: start(schedule, 0, 0), 4: start(schedule, 2, 2)}
    errors = run(schedule, 4, steps).finish()
    assert any("exceeds budget" in error for error in errors)
    steps = {2: start(schedule, 0, 0), 4: start(schedule, 1, rec.SLOT_ENGINE_BASE)}
    errors = run(schedule, 4, steps).finish()
    assert any("partition 0 runs a test" in error for error in errors)


def test_oldest_eligible_goes_first():
    schedule = two_tests()
    steps = {
        8: start(schedule, 1, 1),
        12: start(schedule, 0, 0),
        16: done(1),
        17: combine(done(0), push(record(schedule, 1, rec.STATUS_PASS, 1))),
        18: push(record(schedule, 0, rec.STATUS_PASS, 1)),
        20: {"session_end": 1},
    }
    errors = run(schedule, 4, steps).finish()
    assert any("entry 0 should have gone" in error for error in errors)
    # with the window of partition 0 closed until cycle 7 the same order is legal
    model = SchedModel(schedule, session_entries(schedule), 4)
    level = 0
    for t in range(22):
        view = Cycle(cycle=t, window_open=0b10 if t < 7 else 0b11, rq_level=level, partition_busy=3,
                     **steps.get(t, {}))
        model.step(view)
        level += view.push_valid
    assert model.finish() == []


def test_fairness_count():
    # entry 0 needs more than the budget left while five younger tests go ahead of it
    schedule = [lbist(0, weight=3)] + [lbist(p, weight=1) for p in range(1, 7)]
    steps = {1: start(schedule, 6, 6)}
    for i, entry in enumerate(range(1, 6)):
        steps[3 + 2 * i] = start(schedule, entry, entry)
    errors = run(schedule, 6, steps, length=20).finish()
    assert any("entry 0 passed over by 6 younger entries" in error for error in errors)
    assert any("entry 6 (start at 1) dispatched while 6 older entries waited" in error for error in errors)


def test_expiry_after_completion_is_no_timeout():
    schedule = [lbist(0, weight=1)]
    steps = {
        2: start(schedule, 0, 0),
        10: {"done_valid": 1, "done": {0: rec.DONE_LAYOUT.pack(status=rec.DONE_PASS, detail=9)}},
        12: {"done_valid": 1, "done": {0: rec.DONE_LAYOUT.pack(status=rec.DONE_PASS, detail=9)}, "watchdog": 1},
        14: done(0, detail=9),
        16: push(record(schedule, 0, rec.STATUS_PASS, 1, detail=9)),
        18: {"session_end": 1},
    }
    assert run(schedule, 4, steps).finish() == []
    steps[16] = combine(push(record(schedule, 0, rec.STATUS_TIMEOUT, 1, rec.CAUSE_WATCHDOG, 9)),
                        events(rec.STATUS_TIMEOUT))
    errors = run(schedule, 4, steps).finish()
    assert any("record mismatch" in error for error in errors)


def test_timeout_marks_the_partition():
    schedule = [lbist(0, weight=1), mbist(0, weight=1)]
    aborted = rec.DONE_LAYOUT.pack(status=rec.DONE_ABORTED, detail=3)
    steps = {
        2: start(schedule, 0, 0),
        10: {"watchdog": 1},
        11: {"abort": 1},
        14: {"done_valid": 1, "done_ready": 1, "done": {0: aborted}},
        16: combine(push(record(schedule, 0, rec.STATUS_TIMEOUT, 1, rec.CAUSE_WATCHDOG, 3)),
                    events(rec.STATUS_TIMEOUT)),
        19: push(record(schedule, 1, rec.STATUS_SKIPPED, 0, rec.CAUSE_TARGET_TIMED_OUT)),
        22: {"session_end": 1},
    }
    assert run(schedule, 4, steps).finish() == []
    steps[19] = start(schedule, 1, rec.SLOT_ENGINE_BASE)
    errors = run(schedule, 4, steps, length=30).finish()
    assert any("must be skipped" in error for error in errors)


def test_retry_runs_on_the_same_slot():
    schedule = [lbist(0, weight=1, retry=1)]
    steps = {
        2: start(schedule, 0, 0),
        8: done(0, status=rec.DONE_FAIL, cause=rec.CAUSE_MISMATCH, detail=1),
        12: start(schedule, 0, 0, run=1),
        18: done(0, detail=2),
        20: push(record(schedule, 0, rec.STATUS_RETRIED, 2, detail=2)),
        22: {"session_end": 1},
    }
    assert run(schedule, 4, steps).finish() == []
    steps[12] = start(schedule, 0, 1, run=1)
    errors = run(schedule, 4, steps).finish()
    assert any("second run on slot 1 not asked for" in error for error in errors)


def test_reservations():
    schedule = [lbist(0, weight=9), lbist(1, weight=1)]
    over_budget = record(schedule, 0, rec.STATUS_SKIPPED, 0, rec.CAUSE_OVER_BUDGET)
    steps = {3: start(schedule, 1, 1), 10: push(over_budget)}
    errors = run(schedule, 4, steps, level=64).finish()
    assert any("entry 1 started without a free queue reservation" in error for error in errors)
    assert any("entry 0 skipped without a free queue reservation" in error for error in errors)
    assert any("push of entry 0 into a full queue" in error for error in errors)
    assert any("skipped for its weight while tests were running" in error for error in errors)
    steps = {3: push(over_budget), 6: start(schedule, 1, 1)}
    assert not [error for error in run(schedule, 4, steps, level=62).finish() if "reservation" in error]


def test_completions_in_round_robin_order():
    schedule = [lbist(0), lbist(1), lbist(2)]
    word = rec.DONE_LAYOUT.pack(status=rec.DONE_PASS)
    steps = {
        2: start(schedule, 0, 0),
        4: start(schedule, 1, 1),
        6: start(schedule, 2, 2),
        9: {"done_valid": 0b111, "done": {0: word, 1: word, 2: word}},
        10: {"done_valid": 0b111, "done_ready": 0b001, "done": {0: word, 1: word, 2: word}},
        11: {"done_valid": 0b110, "done_ready": 0b100, "done": {1: word, 2: word}},
        12: {"done_valid": 0b010, "done_ready": 0b010, "done": {1: word}},
    }
    errors = run(schedule, 4, steps).finish()
    assert any("taken before slot 1" in error for error in errors)


def capture_timeout_steps(schedule):
    """Entry 0 (LBIST of partition 0, retry asked) ends with a capture timeout, then entry 1
    (LBIST of partition 0) is skipped and entry 2 (MBIST of group 0) runs."""
    timed_out = record(schedule, 0, rec.STATUS_FAIL, 1, rec.CAUSE_CAPTURE_TIMEOUT)
    return {
        2: start(schedule, 0, 0),
        17: {"capture_stuck": 1},
        20: done(0, status=rec.DONE_FAIL, cause=rec.CAUSE_CAPTURE_TIMEOUT),
        22: combine(push(timed_out), events(rec.STATUS_FAIL)),
        25: push(record(schedule, 1, rec.STATUS_SKIPPED, 0, rec.CAUSE_CAPTURE_STUCK)),
        27: start(schedule, 2, rec.SLOT_ENGINE_BASE),
        33: done(rec.SLOT_ENGINE_BASE, detail=4),
        35: push(record(schedule, 2, rec.STATUS_PASS, 1, detail=4)),
        37: {"session_end": 1},
    }


def test_capture_timeout_is_not_retried():
    schedule = [lbist(0, retry=1), lbist(0), mbist(0)]
    model = run(schedule, 4, capture_timeout_steps(schedule))
    assert model.finish() == []
    assert model.stuck == 0b1

    # a second run of the timed-out test, with or without the stuck channel seen
    for seen in (True, False):
        steps = capture_timeout_steps(schedule)
        steps[22] = start(schedule, 0, 0, run=1)
        if not seen:
            del steps[17]
        errors = run(schedule, 4, steps, length=40).finish()
        assert any("second run on slot 0 not asked for" in error for error in errors)


def test_capture_stuck_skips_later_lbist_only():
    schedule = [lbist(0, retry=1), lbist(0), mbist(0)]

    # the later LBIST started on the stuck partition
    steps = capture_timeout_steps(schedule)
    del steps[25]
    steps[29] = start(schedule, 1, 0)
    errors = run(schedule, 4, steps, length=40).finish()
    assert any("must be skipped (cause 15)" in error for error in errors)

    # the skip recorded with another cause
    steps = capture_timeout_steps(schedule)
    steps[25] = push(record(schedule, 1, rec.STATUS_SKIPPED, 0, rec.CAUSE_TARGET_TIMED_OUT))
    errors = run(schedule, 4, steps).finish()
    assert any("skip record mismatch" in error for error in errors)

    # the MBIST of the group skipped as well
    steps = capture_timeout_steps(schedule)
    for cycle in (27, 33):
        del steps[cycle]
    steps[35] = push(record(schedule, 2, rec.STATUS_SKIPPED, 0, rec.CAUSE_CAPTURE_STUCK))
    errors = run(schedule, 4, steps).finish()
    assert any("entry 2 skipped without a reason" in error for error in errors)


def test_capture_stuck_from_an_earlier_session():
    schedule = [lbist(0), mbist(0), lbist(1)]
    steps = {
        3: push(record(schedule, 0, rec.STATUS_SKIPPED, 0, rec.CAUSE_CAPTURE_STUCK)),
        5: start(schedule, 1, rec.SLOT_ENGINE_BASE),
        7: start(schedule, 2, 1),
        12: done(rec.SLOT_ENGINE_BASE),
        13: combine(done(1), push(record(schedule, 1, rec.STATUS_PASS, 1))),
        14: push(record(schedule, 2, rec.STATUS_PASS, 1)),
        16: {"session_end": 1},
    }
    assert run(schedule, 4, steps, stuck=0b1).finish() == []
    errors = run(schedule, 4, steps).finish()
    assert any("entry 0 skipped without a reason" in error for error in errors)


def test_skip_cause_priority():
    reasons = ("parity_error", "target_timed_out", "capture_stuck", "quiesce", "over_budget")
    causes = (rec.CAUSE_NONE, rec.CAUSE_TARGET_TIMED_OUT, rec.CAUSE_CAPTURE_STUCK, rec.CAUSE_QUIESCE_LOSS,
              rec.CAUSE_OVER_BUDGET)
    assert sched.skip_reason() is None
    for mask in range(1, 1 << len(reasons)):
        given = {name: (rec.CAUSE_QUIESCE_LOSS if name == "quiesce" else True)
                 for i, name in enumerate(reasons) if mask >> i & 1}
        first = min(i for i in range(len(reasons)) if mask >> i & 1)
        assert sched.skip_reason(**given) == causes[first], given


def test_timed_out_target_wins_over_capture_stuck():
    # the MBIST of group 0 times out, and the later LBIST of the stuck partition names the timeout
    schedule = [mbist(0), lbist(0)]
    engine = rec.SLOT_ENGINE_BASE
    aborted = rec.DONE_LAYOUT.pack(status=rec.DONE_ABORTED, detail=3)
    steps = {
        2: start(schedule, 0, engine),
        10: {"watchdog": 1 << engine},
        11: {"abort": 1 << engine},
        14: {"done_valid": 1 << engine, "done_ready": 1 << engine, "done": {engine: aborted}},
        16: combine(push(record(schedule, 0, rec.STATUS_TIMEOUT, 1, rec.CAUSE_WATCHDOG, 3)),
                    {"fault_events": 1 << rec.FAULT_MBIST_TIMEOUT}),
        19: push(record(schedule, 1, rec.STATUS_SKIPPED, 0, rec.CAUSE_TARGET_TIMED_OUT)),
        22: {"session_end": 1},
    }
    assert run(schedule, 4, steps, stuck=0b1).finish() == []
    steps[19] = push(record(schedule, 1, rec.STATUS_SKIPPED, 0, rec.CAUSE_CAPTURE_STUCK))
    errors = run(schedule, 4, steps, stuck=0b1).finish()
    assert any("skip record mismatch" in error for error in errors)


def test_capture_stuck_wins_over_quiesce_timeout():
    schedule = [rec.pack_desc(rec.KIND_LBIST, target=3, online=1, weight=1, watchdog=1),
                rec.pack_desc(rec.KIND_MBIST, target=3, online=1, weight=1, watchdog=1)]
    model = SchedModel(schedule, session_entries(schedule, 3), 4, online=True, stuck=1 << 3)
    pushes = {
        4: record(schedule, 0, rec.STATUS_SKIPPED, 0, rec.CAUSE_CAPTURE_STUCK),
        6: record(schedule, 1, rec.STATUS_SKIPPED, 0, rec.CAUSE_QUIESCE_TIMEOUT),
    }
    level = 0
    for t in range(10):
        values = {"quiesce_timeout": 1 << 3} if t == 1 else {}
        if t in pushes:
            values = push(rec.ResultRecord(**{**pushes[t].__dict__, "online": 1}))
        if t == 8:
            values = {"session_end": 1}
        view = Cycle(cycle=t, rq_level=level, **values)
        model.step(view)
        level += view.push_valid
    assert model.finish() == []


def test_mismatch_before_the_stuck_capture_is_not_retried():
    # the run found a mismatch while its last capture was in flight, and that capture then timed out
    schedule = [lbist(0, retry=1), lbist(0)]
    steps = {
        2: start(schedule, 0, 0),
        18: {"capture_stuck": 1},
        20: combine(done(0, status=rec.DONE_FAIL, cause=rec.CAUSE_MISMATCH, detail=0x77), {"capture_stuck": 1}),
        22: combine(push(record(schedule, 0, rec.STATUS_FAIL, 1, rec.CAUSE_MISMATCH, 0x77)), events(rec.STATUS_FAIL)),
        25: push(record(schedule, 1, rec.STATUS_SKIPPED, 0, rec.CAUSE_CAPTURE_STUCK)),
        27: {"session_end": 1},
    }
    model = run(schedule, 4, steps)
    assert model.finish() == []
    assert model.stuck == 0b1

    # without the stuck channel the same completion asks for the retry
    for cycle in (18, 25):
        del steps[cycle]
    steps[20] = done(0, status=rec.DONE_FAIL, cause=rec.CAUSE_MISMATCH, detail=0x77)
    errors = run(schedule, 4, steps).finish()
    assert any("before its last run completed" in error for error in errors)
