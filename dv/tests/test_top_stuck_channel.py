from pathlib import Path

import pytest

from env import builds
from model import records as rec
from top_stuck_channel import (
    PARTITION,
    expected_records,
    mismatch_scenario,
    priority_scenario,
    session_indexes,
    stuck_scenario,
)

MODULE = Path(__file__).resolve().parent / "top_stuck_channel.py"


def test_stuck_channel_model():
    scenario = stuck_scenario(online=False)
    expected = expected_records(scenario, session_indexes(scenario, False), stuck_entry=0)
    summary = {index: (record.status, record.runs, record.cause) for index, record in expected.items()}
    assert summary[0] == (rec.STATUS_FAIL, 1, rec.CAUSE_CAPTURE_TIMEOUT) and expected[0].detail == 0
    assert summary[1] == (rec.STATUS_SKIPPED, 0, rec.CAUSE_CAPTURE_STUCK) and expected[1].detail == 0
    assert summary[2] == (rec.STATUS_RETRIED, 2, rec.CAUSE_NONE)
    assert rec.MBIST_DETAIL.get(expected[2].detail, "repair") == rec.REPAIR_REPAIRED
    assert summary[3] == (rec.STATUS_PASS, 1, rec.CAUSE_NONE)

    # a later on-line session: capture stuck before the quiesce timeout of the window
    later = expected_records(scenario, session_indexes(scenario, True), stuck=1 << PARTITION,
                             quiesce=rec.CAUSE_QUIESCE_TIMEOUT, online=1)
    assert sorted(later) == [0, 1, 2]
    assert [later[index].cause for index in range(3)] == [rec.CAUSE_CAPTURE_STUCK, rec.CAUSE_CAPTURE_STUCK,
                                                           rec.CAUSE_QUIESCE_TIMEOUT]
    assert all(record.status == rec.STATUS_SKIPPED and record.online for record in later.values())

    # after a cold reset every entry runs
    fresh = expected_records(scenario, session_indexes(scenario, False))
    assert [fresh[index].status for index in range(4)] == [rec.STATUS_PASS, rec.STATUS_PASS, rec.STATUS_RETRIED,
                                                            rec.STATUS_PASS]



def test_skip_priority_model():
    scenario = priority_scenario()
    expected = expected_records(scenario, session_indexes(scenario, False), stuck_entry=0, timeout_entry=1)
    assert (expected[1].status, expected[1].cause) == (rec.STATUS_TIMEOUT, rec.CAUSE_WATCHDOG)
    assert (expected[6].status, expected[6].cause) == (rec.STATUS_SKIPPED, rec.CAUSE_TARGET_TIMED_OUT)
    assert all(expected[index].status == rec.STATUS_PASS for index in range(2, 6))
    assert session_indexes(scenario, True) == [7]
    later = expected_records(scenario, [7], stuck=1 << PARTITION, online=1)
    assert (later[7].status, later[7].cause) == (rec.STATUS_SKIPPED, rec.CAUSE_CAPTURE_STUCK)



def test_mismatch_model():
    scenario = mismatch_scenario()
    status, cause, detail = scenario.entries[0].outcome(scenario)
    assert (status, cause) == (rec.DONE_FAIL, rec.CAUSE_MISMATCH)
    assert rec.LBIST_DETAIL.get(detail, "interval") == 0 and detail


@pytest.mark.parametrize("tests", builds.items(MODULE))
def test_top_stuck_channel(tests):
    builds.run(MODULE, seed=23, tests=tests)
