import sys
from pathlib import Path

import pytest

from env import builds

HERE = Path(__file__).resolve().parent
MODULE = HERE / "top_los_carry.py"


@pytest.mark.parametrize("retry_passes", (True, False))
def test_carry_case_in_the_model(retry_passes):
    """The directed cases depend on the carry: the first test passes, and the second fails run 1
    in interval 0 only from what the first left, so a model that started it afresh would pass it.
    With run 1 stopped before the launch that ends interval 0, or after that pattern's capture
    as at the ports, the retry passes with one seed of the second test, and with the other it
    fails again and its dump holds failing words."""
    if str(HERE) not in sys.path:
        sys.path.insert(0, str(HERE))
    from top_los_carry import FAILING_RETRY, PASSING_RETRY, carry_scenario, model_runs

    from env import dump_check
    from model import dump
    from model import records as rec

    scenario, first, second = carry_scenario(PASSING_RETRY if retry_passes else FAILING_RETRY)
    run, carried, fresh, model = model_runs(scenario, first, second)
    assert run.passed
    assert not carried.passed and carried.interval == 0
    assert fresh.passed
    # captures before the launch that ends interval 0
    ended = 1 << second.interval_log
    for captures in (ended, ended + 1):
        unit = dump.DumpUnit(scenario.dump_config())
        item = dump_check.predict(1, second, scenario, unit, start=model, first_activity=(carried.strobes, captures))
        assert item.taken
        assert item.record.status == (rec.STATUS_RETRIED if retry_passes else rec.STATUS_FAIL)
        assert bool(item.failing_words()) != retry_passes


def test_carried_dump_prediction():
    """The dump of the second test is predicted from the content the first left: a retry dumped
    complete, where a start at the partition's own state would pass run 1 and dump nothing. With
    a start given, DumpEntry.runs gives the runs of lbist.retry_runs from that start."""
    if str(HERE) not in sys.path:
        sys.path.insert(0, str(HERE))
    from top_los_carry import carry_scenario, model_runs

    from env import dump_check
    from model import dump, lbist
    from model import records as rec

    scenario, first, second = carry_scenario()
    *_, model = model_runs(scenario, first, second)
    carried = dump_check.predict(1, second, scenario, dump.DumpUnit(scenario.dump_config()), start=model)
    own = dump_check.predict(1, second, scenario, dump.DumpUnit(scenario.dump_config()))
    assert carried.record.status == rec.STATUS_RETRIED and carried.status == dump.DUMP_COMPLETE
    assert own.record.status == rec.STATUS_PASS and own.status == dump.DUMP_NONE and not own.taken

    def outline(runs):
        return [(run.passed, run.interval, run.misr, run.raw) for run in runs]

    test = second.test(scenario)
    signatures = second.signatures(scenario)
    for activity in (None, (6, 1)):
        direct = lbist.retry_runs(model, test, signatures, activity)
        assert outline(second.runs(scenario, model, activity)) == outline(direct)


@pytest.mark.parametrize("tests", builds.items(MODULE))
def test_top_los_carry(tests):
    builds.run(MODULE, seed=19, tests=tests)


def test_replay_of_a_whole_run():
    """Replaying every strobe and capture of a run leaves the content that the run itself leaves,
    and replaying part of it leaves the content after the last strobe given."""
    if str(HERE) not in sys.path:
        sys.path.insert(0, str(HERE))
    from top_los_carry import carry_scenario

    from model import lbist

    scenario, first, _ = carry_scenario()
    test = first.test(scenario)
    whole = first.partition_model()
    run = lbist.run_lbist(whole, test)
    replayed = lbist.replay_run(first.partition_model(), test, run.strobes, test.total_patterns)
    assert (replayed.state == whole.state).all()
    part = lbist.replay_run(first.partition_model(), test, 2, 0)
    stream = lbist.scan_in_stream(test.seed, 2)
    assert [int(bit) for bit in part.state[:, 0]] == [stream[1] >> chain & 1 for chain in range(part.chains)]
