import logging

import cocotb
import numpy as np

from env import dump_check, offline
from env.bench import Bench
from env.scan import port_activity
from env.scenario import LbistEntry
from model import dump, lbist
from model import records as rec

CYCLE_NS = 2.5
PARTITION = 5
LENGTH = 4
TABLE = (
    rec.CaptureProc(0b0001, True),
    rec.CaptureProc(0b0011),
    rec.CaptureProc(0b0011, True),
    rec.CaptureProc(0b0001),
    rec.CaptureProc(0b0001),
    rec.CaptureProc(0b0001),
    rec.CaptureProc(0b0001),
    rec.CaptureProc(0b0001),
)
# slow to rise on the last flop of chain 39, which the second test's first launch sees only from
# what the first test left
TRANSITION = (39, LENGTH - 1, True)
DUMP_BUFFER = {"base": 0x4000_0000, "size": 0x1_0000, "limit": rec.MAX_DUMP_LIMIT, "timeout": 0x400}
# seeds of the second test: the retry passes from what run 1 left with the first, and fails again
# with failing words in the dump with the second
PASSING_RETRY = 0x5C8F_95AB_2D68_7737
FAILING_RETRY = 0x9E19_D226_1405_221D
log = logging.getLogger("cocotb.los_carry")


def carry_scenario(second_seed=PASSING_RETRY):
    """Two launch-on-shift tests in a row on one partition: the first passes, and the second
    fails run 1 in interval 0 and dumps its retry."""
    scenario = dump_check.DumpScenario(dump_buffer=DUMP_BUFFER)
    scenario.capture_table = TABLE
    first = LbistEntry(PARTITION, seed=0xBC15_F910_252F_6A87, patterns=5, length=LENGTH, interval_log=1, at_speed=True,
                       capture_first=0, capture_count=1, transitions=(TRANSITION,))
    second = dump_check.DumpEntry(PARTITION, seed=second_seed, patterns=8, length=LENGTH, interval_log=1,
                                  sig_base=-(-first.patterns >> first.interval_log), at_speed=True,
                                  capture_first=2, capture_count=1, transitions=(TRANSITION,))
    scenario.add(first)
    scenario.add(second)
    return scenario, first, second


def model_runs(scenario, first, second, activity=None):
    """The first test's run and the second test's run 1 from what the first left, each against
    its stored signatures, and the partition model after the first test. Without activity the
    first test runs to its end in the model, otherwise it is replayed to its strobes and
    captures at the ports."""
    model = first.partition_model()
    start = model.copy()
    run = lbist.run_lbist(model.copy(), first.test(scenario), expected=first.signatures(scenario))
    if activity is None:
        lbist.run_lbist(model, first.test(scenario))
    else:
        lbist.replay_run(model, first.test(scenario), *activity)
    carried = lbist.run_lbist(model.copy(), second.test(scenario), expected=second.signatures(scenario))
    fresh = lbist.run_lbist(start, second.test(scenario), expected=second.signatures(scenario))
    return run, carried, fresh, model


def chain_words(model):
    packed = np.packbits(model.state.T, axis=1, bitorder="little")
    return [int.from_bytes(row.tobytes(), "little") for row in packed]


@cocotb.test(timeout_time=150_000 * CYCLE_NS, timeout_unit="ns")
async def second_launch_from_first(dut):
    """A partition with a slow-to-rise fault runs two at-speed tests that start with a
    launch-on-shift pattern. The first passes. The second launches its first pattern from the
    chain content the first left, which shows the fault, so run 1 fails in interval 0, and
    its retry launches from what run 1 left, passes and dumps interval 0. From the partition's
    content before the first test the second would pass. The records, the dump region, the
    bursts and the dump registers follow the model, with the chain content carried through the
    strobes and captures each run gave at the ports, and the words in memory match the
    scan-out words at the ports."""
    await carried_dump(dut, PASSING_RETRY, True)


@cocotb.test(timeout_time=150_000 * CYCLE_NS, timeout_unit="ns")
async def retry_fails_from_carried_content(dut):
    """As second_launch_from_first with another seed for the second test, whose retry fails
    again from what run 1 left, so the dump holds words that differ from the fault-free
    response. A start at the partition's own state would pass run 1 and dump nothing."""
    await carried_dump(dut, FAILING_RETRY, False)


async def carried_dump(dut, second_seed, retry_passes):
    bench = Bench(dut, seed=74)
    bench.unmeasured_counter_clocks()
    scenario, first, second = carry_scenario(second_seed)
    run, carried, fresh, _ = model_runs(scenario, first, second)
    assert run.passed, "the first test fails in the model"
    assert not carried.passed and carried.interval == 0, "the second test does not fail interval 0 from the carry"
    assert fresh.passed, "the second test fails in the model without the carry"
    assert scenario.boot().valid, "the model rejects the image"

    bench.scan.record_words(PARTITION)
    await offline.start(bench, scenario)
    await offline.wait_boot(bench, 20_000)
    await offline.wait_idle(bench, 60_000)

    activity = bench.scan.run_activity(PARTITION)
    log.info("runs at the ports (entry, strobes, capture requests): %s", activity)
    problems = []
    if [number for number, _, _ in activity] != [0, 1, 1]:
        problems.append(f"runs of entries {[number for number, _, _ in activity]} on partition {PARTITION}, "
                        f"expected 0, 1, 1")
        activity = (activity + [(None, 0, 0)] * 3)[:3]
    # activity of each run from the LBIST section and the model's stop points
    first_test, second_test = first.test(scenario), second.test(scenario)
    first_activity = port_activity(first_test, run)
    run, carried, _, model = model_runs(scenario, first, second, first_activity)
    second_activity = port_activity(second_test, carried)
    _, retry = lbist.retry_runs(model, second_test, second.signatures(scenario), second_activity)
    predicted = [(0, *first_activity), (1, *second_activity), (1, *port_activity(second_test, retry))]
    if activity != predicted:
        problems.append(f"runs at the ports {activity}, the specification gives {predicted}")
    activity = predicted
    unit = dump.DumpUnit(scenario.dump_config())
    expected = dump_check.predict(1, second, scenario, unit, start=model, first_activity=activity[1][1:])
    first_record = rec.ResultRecord(0, rec.KIND_LBIST, PARTITION, rec.STATUS_PASS if run.passed else rec.STATUS_FAIL,
                                    1, rec.CAUSE_NONE if run.passed else rec.CAUSE_MISMATCH, 0, run.detail())
    log.info("model: first test %s, second test %s, dump %s", first_record.describe(), expected.record.describe(),
             dump.status_name(expected.status))

    records, session = await offline.finish_session(bench, scenario, {0: first_record, 1: expected.record})
    problems += session
    if expected.record.status != (rec.STATUS_RETRIED if retry_passes else rec.STATUS_FAIL):
        problems.append(f"the model gives {expected.record.describe()} from the activity at the ports, not the "
                        f"{'passing' if retry_passes else 'failing'} retry this case is made for")
    if not retry_passes and not expected.failing_words():
        problems.append("the model's dump holds no failing word")
    problems += dump_check.memory_problems(bench, expected)
    problems += dump_check.port_word_problems(bench, expected, scenario)
    problems += dump_check.burst_problems(bench, expected)
    problems += await dump_check.register_problems(bench, unit)
    problems += dump_check.walk_problems(bench, unit, [expected])

    # the bench's chains against the model replayed over all three runs
    lbist.replay_run(model, second.test(scenario), *activity[1][1:])
    lbist.replay_run(model, second.test(scenario), *activity[2][1:])
    if chain_words(model) != bench.scan.chains[PARTITION].words:
        problems.append("the partition's chains after the session differ from the model's carried content")
    offline.conclude(bench, problems)
