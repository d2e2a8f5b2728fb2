import logging
from dataclasses import replace

import cocotb

from env import offline
from env.corner_models import SignalLog
from env.corner_session import (
    WINDOW_PORTS,
    aborted_record,
    clear_faults,
    corner_bench,
    empty_offline,
    fault_sources,
    finish_offline,
    run_online,
    start,
)
from env.scenario import LbistEntry, MbistEntry, Scenario
from env.scoreboard import compare
from model import march, sched
from model import records as rec

CYCLE_NS = 2.5
PARTITION = 6
OTHER = 9
# capture 3 of the first run never gets its capture-done
HELD_CAPTURE = 3
LENGTH = 8
# quiesce timeout of the header, in units of 1,024 cycles, long enough to tell a wait from an end at once
QUIESCE_TIMEOUT = 8
AT_ONCE_CYCLES = 2_000
log = logging.getLogger("cocotb.stuck")


def stuck_scenario(online):
    """An LBIST with retry asked whose capture-done never comes, then another LBIST and an MBIST
    with a repairable fault on the same partition. The off-line form adds an LBIST of another
    partition, and marks the entries of the stuck partition for on-line sessions too."""
    scenario = Scenario(quiesce_timeout=QUIESCE_TIMEOUT)
    flags = {"offline": not online, "online": True}
    common = {"patterns": 8, "length": LENGTH, "interval_log": 3}
    scenario.add(LbistEntry(PARTITION, sig_base=0, retry=True, watchdog=16, **common, **flags))
    scenario.add(LbistEntry(PARTITION, seed=0x5A5A_1234_0F0F_9999, sig_base=1, retry=True, **common, **flags))
    scenario.add(MbistEntry(
        PARTITION, first_macro=0, last_macro=1, address_bits=4, column_bits=1, latency=2, repair=True,
        background=rec.BG_CHECKERBOARD, faults={1: [march.stuck_at(0x0B, 77, 1)]}, **flags,
    ))
    if not online:
        scenario.add(LbistEntry(OTHER, seed=0x1357_9BDF_2468_ACE1, sig_base=2, **common))
    return scenario


def expected_records(scenario, indexes, stuck=0, stuck_entry=None, quiesce=None, online=0, timeout_entry=None):
    """Records of a session from the model, in list order: the entry whose capture never ends
    fails with cause capture timeout after one run, the fault-free march of timeout_entry runs
    into its watchdog, and every entry skipped for a timed-out target, a stuck channel or a
    quiesce timeout gets the cause that the skip priority names."""
    result = {}
    timed_out = set()
    for index in indexes:
        entry = scenario.entries[index]
        model_entry = sched.Entry.of(index, entry.desc())
        if index == stuck_entry:
            record = rec.ResultRecord(index, entry.kind, entry.target, rec.STATUS_FAIL, 1, rec.CAUSE_CAPTURE_TIMEOUT,
                                      0, 0)
            stuck |= 1 << entry.target
        elif index == timeout_entry:
            record = aborted_record(index, entry, rec.CAUSE_WATCHDOG)
            timed_out.add(entry.target)
        else:
            cause = sched.skip_reason(target_timed_out=entry.target in timed_out,
                                      capture_stuck=sched.capture_stuck(model_entry, stuck), quiesce=quiesce)
            if cause is not None:
                record = rec.ResultRecord(index, entry.kind, entry.target, rec.STATUS_SKIPPED, 0, cause, 0, 0)
            else:
                record = entry.expect(index, scenario)
        result[index] = replace(record, online=online)
    return result


def session_indexes(scenario, online):
    return [index for index, entry in enumerate(scenario.entries) if (entry.online if online else entry.offline)]


def stuck_event(bench, signals, session_start):
    """The cycle in which the held capture request fell, and the problems of the timeout."""
    problems = []
    held_at = bench.scan.held.get(PARTITION)
    falls = [cycle for cycle in signals.edges("o_cap_req", PARTITION, 0, session_start)
             if held_at is not None and cycle > held_at]
    if held_at is None or not falls:
        problems.append(f"held capture request at {held_at} never dropped")
        return None, problems
    if not rec.CAPTURE_TIMEOUT_CYCLES <= falls[0] - held_at <= rec.CAPTURE_TIMEOUT_CYCLES + 16:
        problems.append(f"capture request held {falls[0] - held_at} cycles before the channel was marked stuck")
    return falls[0], problems


def after_stuck_problems(bench, signals, session_start, stuck_at, online):
    """No capture request and no shift strobe on the partition after its channel stuck, one
    first run only, and the partition in reset with its clamps on (and, on-line, its quiesce
    request up) from then on."""
    problems = []
    dut = bench.dut
    rises = signals.edges("o_cap_req", PARTITION, 1, session_start)
    if len(rises) != HELD_CAPTURE + 1 or any(cycle > stuck_at for cycle in rises):
        problems.append(f"capture requests at {rises}, expected {HELD_CAPTURE + 1} up to the stuck event at {stuck_at}")
    if bench.scan.abandoned[PARTITION] != 1:
        problems.append(f"{bench.scan.abandoned[PARTITION]} capture requests abandoned, expected 1")
    shifts = bench.scan.shift_cycles[PARTITION]
    late = [cycle for cycle in shifts if cycle > stuck_at]
    if late:
        problems.append(f"{len(late)} shift strobes after the stuck event, the first at {late[0]}")
    if len(shifts) != (HELD_CAPTURE + 1) * LENGTH:
        problems.append(f"{len(shifts)} shift strobes on the partition, expected {(HELD_CAPTURE + 1) * LENGTH} of the "
                        f"first run")
    clamp_falls = signals.edges("o_clamp", PARTITION, 0, stuck_at)
    if clamp_falls:
        problems.append(f"clamp of the stuck partition fell at {clamp_falls}")
    if online:
        quiesce_falls = signals.edges("o_quiesce_req", PARTITION, 0, stuck_at)
        if quiesce_falls:
            problems.append(f"quiesce request of the stuck partition fell at {quiesce_falls}")
        if not dut.o_quiesce_req.value.to_unsigned() >> PARTITION & 1:
            problems.append("quiesce request of the stuck partition low after the session")
    resets = dut.o_part_rst_req.value.to_unsigned()
    clamps = dut.o_clamp.value.to_unsigned()
    if not (resets >> PARTITION & 1 and clamps >> PARTITION & 1):
        problems.append(f"after the session o_part_rst_req {resets:#06x} and o_clamp {clamps:#06x}, partition "
                        f"{PARTITION} must stay in reset with its clamps on")
    if dut.o_scan_en.value.to_unsigned() >> PARTITION & 1:
        problems.append("scan enable high on the stuck partition after the session")
    return problems


async def later_online_session(bench, scenario, signals, stuck_at):
    """An on-line session of the stuck partition: the LBIST entries are skipped as capture stuck,
    the window cannot open, so the MBIST ends at once with a quiesce timeout, and no capture
    request or strobe reaches the partition."""
    problems = []
    await clear_faults(bench)
    started = await run_online(bench, PARTITION, 40_000)
    elapsed = bench.cycle - started
    if elapsed > AT_ONCE_CYCLES:
        problems.append(f"on-line session of the stuck partition took {elapsed} cycles")
    records = await bench.apb.drain()
    expected = expected_records(scenario, session_indexes(scenario, True), stuck=1 << PARTITION,
                                quiesce=rec.CAUSE_QUIESCE_TIMEOUT, online=1)
    problems += compare(records, expected)
    sources = offline.record_sources(records) | 1 << rec.FAULT_QUIESCE_TIMEOUT
    seen = await fault_sources(bench)
    if seen != sources:
        problems.append(f"FAULT_STATUS sources {seen:#x} after the later on-line session, expected {sources:#x}")
    rises = signals.edges("o_cap_req", PARTITION, 1, stuck_at)
    if rises:
        problems.append(f"capture requests at {rises} after the stuck event")
    if bench.memory.first_access[PARTITION] is not None and bench.memory.last_access[PARTITION] > started:
        problems.append(f"group {PARTITION} accessed at {bench.memory.last_access[PARTITION]} in the later session")
    return problems


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def stuck_channel_offline(dut):
    """Off-line: capture-done never comes on an LBIST that asks for a retry. It fails once with
    capture timeout, the later LBIST of its partition is skipped as capture stuck, the MBIST of
    its group runs as the model says, and the partition stays in reset with its clamps on
    through a later on-line session until the next cold reset."""
    bench = corner_bench(dut, seed=61)
    bench.unmeasured_counter_clocks()
    scenario = stuck_scenario(online=False)
    bench.scan.hold(PARTITION, HELD_CAPTURE)
    await start(bench, scenario)
    signals = SignalLog(bench, WINDOW_PORTS).start()
    session_start = bench.cycle
    await offline.wait_boot(bench, 20_000)

    indexes = session_indexes(scenario, False)
    expected = expected_records(scenario, indexes, stuck_entry=0)
    records, problems = await finish_offline(bench, scenario, expected, extra_sources=1 << rec.FAULT_CAPTURE_TIMEOUT,
                                             stuck=1 << PARTITION)
    stuck_at, timing = stuck_event(bench, signals, session_start)
    problems += timing
    if stuck_at is not None:
        problems += after_stuck_problems(bench, signals, session_start, stuck_at, online=False)
        problems += await later_online_session(bench, scenario, signals, stuck_at)
        problems += after_stuck_problems(bench, signals, session_start, stuck_at, online=False)
    if not problems:
        seen = await fault_sources(bench)
        await clear_faults(bench)
        if seen >> rec.FAULT_CAPTURE_TIMEOUT & 1:
            problems.append("capture-timeout fault raised again after the stuck event")
    assert not problems, "before the cold reset:\n  " + "\n  ".join(problems)

    # a cold reset frees the partition
    await bench.core_reset()
    await bench.apb.unlock()
    await bench.apb.write(rec.REG_FAULT_IRQ_EN, offline.SESSION_DONE_IRQ)
    expected = expected_records(scenario, indexes)
    _, problems = await finish_offline(bench, scenario, expected)
    assert not problems, "after the cold reset:\n  " + "\n  ".join(problems)
    bench.check()


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def stuck_channel_online(dut):
    """On-line: the same three entries in an on-line session of the partition. The window stays
    open for the MBIST, the quiesce request stays up with the partition in reset and clamped,
    a second on-line session ends at once with a quiesce timeout, and a cold reset frees the
    partition."""
    bench = corner_bench(dut, seed=62)
    bench.unmeasured_counter_clocks()
    scenario = stuck_scenario(online=True)
    bench.scan.hold(PARTITION, HELD_CAPTURE)
    await start(bench, scenario)
    await empty_offline(bench, scenario)
    signals = SignalLog(bench, WINDOW_PORTS).start()
    session_start = bench.cycle

    indexes = session_indexes(scenario, True)
    await run_online(bench, PARTITION, 100_000)
    records = await bench.apb.drain()
    expected = expected_records(scenario, indexes, stuck_entry=0, online=1)
    problems = compare(records, expected)
    sources = offline.record_sources(records) | 1 << rec.FAULT_CAPTURE_TIMEOUT
    seen = await fault_sources(bench)
    if seen != sources:
        problems.append(f"FAULT_STATUS sources {seen:#x}, expected {sources:#x}")
    stuck_at, timing = stuck_event(bench, signals, session_start)
    problems += timing
    if stuck_at is not None:
        problems += after_stuck_problems(bench, signals, session_start, stuck_at, online=True)
        problems += await later_online_session(bench, scenario, signals, stuck_at)
        problems += after_stuck_problems(bench, signals, session_start, stuck_at, online=True)
    if not problems:
        seen = await fault_sources(bench)
        if seen >> rec.FAULT_CAPTURE_TIMEOUT & 1:
            problems.append("capture-timeout fault raised again after the stuck event")
    await clear_faults(bench)
    assert not problems, "before the cold reset:\n  " + "\n  ".join(problems)

    # a cold reset frees the partition, and the on-line session runs every entry
    await bench.core_reset()
    await bench.apb.unlock()
    await bench.apb.write(rec.REG_FAULT_IRQ_EN, offline.SESSION_DONE_IRQ)
    await empty_offline(bench, scenario)
    await run_online(bench, PARTITION, 100_000)
    records = await bench.apb.drain()
    problems = compare(records, expected_records(scenario, indexes, online=1))
    quiesce = bench.dut.o_quiesce_req.value.to_unsigned()
    if quiesce:
        problems.append(f"quiesce requests {quiesce:#06x} after the session")
    assert not problems, "after the cold reset:\n  " + "\n  ".join(problems)
    bench.check()


def priority_scenario():
    """Budget 4: the LBIST of the partition sticks, then the full-weight fault-free MBIST of its
    group runs into its watchdog. Four full-weight LBISTs of other partitions keep the later
    LBIST of the partition out of the dispatch window until then, so that it meets both the
    timed-out target and the stuck channel. An on-line LBIST of the partition follows."""
    scenario = Scenario(budget=4, quiesce_timeout=QUIESCE_TIMEOUT)
    common = {"patterns": 8, "length": LENGTH, "interval_log": 3}
    scenario.add(LbistEntry(PARTITION, sig_base=0, retry=True, watchdog=16, **common))
    scenario.add(MbistEntry(PARTITION, first_macro=0, last_macro=3, address_bits=6, column_bits=2, weight=4,
                            watchdog=1))
    for number, partition in enumerate((10, 11, 12, 13)):
        scenario.add(LbistEntry(partition, seed=0x2468_0000_1357_0001 + 77 * number, sig_base=1 + number, weight=4,
                                **common))
    scenario.add(LbistEntry(PARTITION, seed=0x5A5A_1234_0F0F_9999, sig_base=5, **common))
    scenario.add(LbistEntry(PARTITION, seed=0x0F1E_2D3C_4B5A_6978, sig_base=6, offline=False, online=True,
                            **common))
    return scenario


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def stuck_channel_skip_priority(dut):
    """A later LBIST of a stuck partition whose target also timed out in the session names the
    timeout, as the skip priority puts target timed out before capture stuck. In a later on-line
    session an LBIST of the partition alone is skipped as capture stuck without asking for a
    window, so no quiesce request rises and no quiesce-timeout fault is raised."""
    bench = corner_bench(dut, seed=63)
    bench.unmeasured_counter_clocks()
    scenario = priority_scenario()
    march_cycles = 4 * 10 * (1 << 6)
    assert march_cycles > rec.WDOG_UNIT_CYCLES, "the march would end before its watchdog"
    bench.scan.hold(PARTITION, HELD_CAPTURE)
    await start(bench, scenario)
    signals = SignalLog(bench, WINDOW_PORTS).start()
    session_start = bench.cycle
    await offline.wait_boot(bench, 20_000)

    expected = expected_records(scenario, session_indexes(scenario, False), stuck_entry=0, timeout_entry=1)
    assert expected[6].cause == rec.CAUSE_TARGET_TIMED_OUT, "the model names another cause"
    _, problems = await finish_offline(bench, scenario, expected, extra_sources=1 << rec.FAULT_CAPTURE_TIMEOUT,
                                       stuck=1 << PARTITION)
    stuck_at, timing = stuck_event(bench, signals, session_start)
    problems += timing
    if stuck_at is not None:
        problems += after_stuck_problems(bench, signals, session_start, stuck_at, online=False)

    # an on-line session with the LBIST alone
    await clear_faults(bench)
    since = bench.cycle
    started = await run_online(bench, PARTITION, 40_000)
    if bench.cycle - started > AT_ONCE_CYCLES:
        problems.append(f"on-line session of the stuck partition took {bench.cycle - started} cycles")
    records = await bench.apb.drain()
    problems += compare(records, expected_records(scenario, [7], stuck=1 << PARTITION, online=1))
    seen = await fault_sources(bench)
    if seen:
        problems.append(f"FAULT_STATUS sources {seen:#x} after an on-line session of skips alone")
    quiesce = signals.edges("o_quiesce_req", PARTITION, 1, since)
    if quiesce:
        problems.append(f"quiesce request of the stuck partition rose at {quiesce}")
    assert not problems, "\n  ".join(problems)
    bench.check()


MISMATCH_CAPTURE = 1


def mismatch_scenario():
    """A faulty partition whose first interval, one pattern long, mismatches while the capture of
    the second pattern is in flight, and that capture never gets its capture-done. A later LBIST
    of the partition follows."""
    scenario = Scenario()
    # both entries carry the fault, because the bench keeps one model of the partition
    common = {"patterns": 4, "length": LENGTH, "interval_log": 0, "faults": ((0, 0, 1),)}
    scenario.add(LbistEntry(PARTITION, sig_base=0, retry=True, **common))
    scenario.add(LbistEntry(PARTITION, seed=0x5A5A_1234_0F0F_9999, sig_base=4, **common))
    return scenario


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def mismatch_then_stuck(dut):
    """The run found a mismatch while its capture was in flight, and that capture then timed
    out. The record keeps fail, cause mismatch and the run's detail after one run, the test is
    not retried although it asks for it, and the later LBIST is skipped as capture stuck. A
    first boot with every capture-done shows that the run requests that capture before it ends
    with the mismatch."""
    bench = corner_bench(dut, seed=64)
    bench.unmeasured_counter_clocks()
    scenario = mismatch_scenario()
    entry = scenario.entries[0]
    status, cause, detail = entry.outcome(scenario)
    assert (status, cause, rec.LBIST_DETAIL.get(detail, "interval")) == (rec.DONE_FAIL, rec.CAUSE_MISMATCH, 0), \
        "the model does not fail the first interval"
    await start(bench, scenario)
    signals = SignalLog(bench, WINDOW_PORTS).start()
    await offline.wait_boot(bench, 20_000)
    expected = {index: item.expect(index, scenario) for index, item in enumerate(scenario.entries)}
    _, problems = await finish_offline(bench, scenario, expected)
    rises = signals.edges("o_cap_req", PARTITION, 1, 0)
    shifts = bench.scan.shift_cycles[PARTITION]
    first_run = [cycle for cycle in rises if cycle < shifts[(MISMATCH_CAPTURE + 1) * LENGTH]]
    if len(first_run) != MISMATCH_CAPTURE + 1:
        problems.append(f"first run requested captures at {first_run}, expected {MISMATCH_CAPTURE + 1}")
    assert not problems, "with every capture-done:\n  " + "\n  ".join(problems)

    # the capture in flight at the mismatch never ends
    captures = len(bench.scan.captures[PARTITION])
    bench.scan.hold(PARTITION, captures + MISMATCH_CAPTURE)
    shifts_before = len(bench.scan.shift_cycles[PARTITION])
    await clear_faults(bench)
    await bench.core_reset()
    await bench.apb.unlock()
    await bench.apb.write(rec.REG_FAULT_IRQ_EN, offline.SESSION_DONE_IRQ)
    session_start = bench.cycle
    expected = {
        0: rec.ResultRecord(0, rec.KIND_LBIST, PARTITION, rec.STATUS_FAIL, 1, rec.CAUSE_MISMATCH, 0, detail),
        1: rec.ResultRecord(1, rec.KIND_LBIST, PARTITION, rec.STATUS_SKIPPED, 0, rec.CAUSE_CAPTURE_STUCK, 0, 0),
    }
    _, problems = await finish_offline(bench, scenario, expected, extra_sources=1 << rec.FAULT_CAPTURE_TIMEOUT,
                                       stuck=1 << PARTITION)
    stuck_at, timing = stuck_event(bench, signals, session_start)
    problems += timing
    rises = signals.edges("o_cap_req", PARTITION, 1, session_start)
    shifts = bench.scan.shift_cycles[PARTITION][shifts_before:]
    if len(rises) != MISMATCH_CAPTURE + 1:
        problems.append(f"capture requests at {rises}, expected {MISMATCH_CAPTURE + 1} in the one run")
    if len(shifts) != (MISMATCH_CAPTURE + 1) * LENGTH:
        problems.append(f"{len(shifts)} shift strobes, expected {(MISMATCH_CAPTURE + 1) * LENGTH} up to the held "
                        f"capture")
    if stuck_at is not None and [cycle for cycle in shifts if cycle > stuck_at]:
        problems.append("shift strobes after the stuck event")
    assert not problems, "with the capture held:\n  " + "\n  ".join(problems)
    bench.check()
