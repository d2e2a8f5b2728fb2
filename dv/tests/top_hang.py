import functools
import logging

import cocotb

from env import offline
from env.bench import PLL_OBS_PERIOD_PS, Bench
from env.corner_models import LateFaultMacro, SignalLog, model_outcome
from env.corner_session import (
    WINDOW_PORTS,
    aborted_record,
    corner_bench,
    empty_offline,
    fault_sources,
    finish_offline,
    run_online,
    start,
)
from env.scenario import LbistEntry, MbistEntry, Scenario, TraceEntry
from env.scoreboard import compare
from model import march
from model import records as rec

CYCLE_NS = 2.5
CLOCK_PORTS = ("o_pll_req", "o_clk_sel_req", "i_clk_sel_ack", "i_pll_lock")
# synchronizer, state register and registered event, with a few cycles to spare
EVENT_MARGIN = 8
# register stages from a requester letting go to a new PLL request
RELEASE_MARGIN = 16
log = logging.getLogger("cocotb.hang")


class SecondRunFaultMacro(march.Macro):
    """Macro whose `late` faults appear after a given number of reads, that is once the first
    run of a test has read every word as often as its program reads it."""

    def __init__(self, *args, late=(), after_reads=0, **kwargs):
        self.late = list(late)
        self.after_reads = after_reads
        self.reads_seen = 0
        super().__init__(*args, **kwargs)

    def read(self, address):
        data = super().read(address)
        self.reads_seen += 1
        if self.late and self.reads_seen == self.after_reads:
            self.inject(*self.late)
            self.late = []
        return data


def hold_select_acknowledge(bench):
    """The partitions' clock-select acknowledge goes high and stays high whatever the request
    does, as a clock controller stuck on the PLL clock."""

    async def stuck(value):
        bench.dut.i_clk_sel_ack.value = 1

    bench.pll._acknowledge = stuck
    bench.dut.i_clk_sel_ack.value = 1


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def select_acknowledge_stuck_high(dut):
    """The clock-select acknowledge is high before an at-speed LBIST needs the switch and never
    falls. The wait for it has the clock-select timeout as its bound: within that timeout of
    the lock qualifying, the request rises or the clock-select timeout is raised, and the test
    does not run into its watchdog."""
    partition = 5
    select_timeout = 64
    bench = corner_bench(dut, seed=41)
    bench.unmeasured_counter_clocks()
    entry = LbistEntry(partition, patterns=4, length=8, interval_log=0, at_speed=True, retry=True, watchdog=8)
    scenario = Scenario(clksel_timeout=select_timeout)
    scenario.add(entry)
    done, _, _ = entry.outcome(scenario)
    assert done == rec.DONE_PASS, "the model fails the LBIST"

    await start(bench, scenario)
    hold_select_acknowledge(bench)
    signals = SignalLog(bench, CLOCK_PORTS).start()
    session_start = bench.cycle

    # a record the specification allows: the switch completes on the high acknowledge and the
    # test passes, or the clock-select timeout fails it without a retry
    passed = entry.expect(0, scenario)
    timed_out = aborted_record(0, entry, rec.CAUSE_CLKSEL_TIMEOUT)

    await offline.wait_idle(bench, 150_000)
    records = await bench.apb.drain()
    sources = await bench.apb.fault_status()
    problems = []
    if len(records) != 1:
        problems.append(f"{len(records)} records, expected one")
    elif compare(records, {0: passed}) and compare(records, {0: timed_out}):
        problems.append(f"record {records[0]}, expected {passed} or {timed_out}")

    lock_rises = signals.edges("i_pll_lock", 0, 1, session_start)
    select_rises = signals.edges("o_clk_sel_req", 0, 1, session_start)
    if not lock_rises:
        problems.append("the PLL never locked")
    else:
        bound = lock_rises[0] + rec.LOCK_STABLE_CYCLES + select_timeout + EVENT_MARGIN
        select_in_time = [cycle for cycle in select_rises if cycle <= bound]
        if not select_in_time and not sources >> rec.FAULT_CLKSEL_TIMEOUT & 1:
            problems.append(f"lock at {lock_rises[0]}: no clock-select request by cycle {bound} (rises {select_rises}) "
                            f"and no clock-select timeout (FAULT_STATUS {sources:#x})")
    if sources >> rec.FAULT_LBIST_TIMEOUT & 1:
        problems.append("the LBIST ended by its watchdog")
    log.info("lock %s, clock select %s, PLL request %s, FAULT_STATUS %#x", lock_rises, select_rises,
             signals.changes["o_pll_req"], sources)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def trace_waits_for_aborted_capture(dut):
    """Lock is lost while an at-speed LBIST holds its capture handshake open. The trace reaches
    its PLL windows during that handshake, so only the LBIST blocks the PLL request. Once the
    handshake ends the request rises again for the trace, lock is qualified afresh and the trace
    passes, long before its watchdog."""
    partition, held = 3, 1
    hold_cycles = 3_000
    bench = corner_bench(dut, seed=52)
    scenario = Scenario()
    lbist = LbistEntry(partition, patterns=40, length=8, interval_log=2, at_speed=True, retry=True, watchdog=32)
    trace = TraceEntry(window=256, samples=3, watchdog=64)
    scenario.add(lbist)
    scenario.add(trace)
    bench.scan.hold(partition, held, delay=hold_cycles)
    signals = SignalLog(bench, CLOCK_PORTS + WINDOW_PORTS).start()
    await start(bench, scenario)
    session_start = bench.cycle
    dropped = []
    held_request = []

    async def drop_lock():
        await bench.until(lambda: partition in bench.scan.held, 60_000, "held capture")
        held_request.append(bench.scan.held[partition])
        await bench.cycles(20)
        dropped.append(bench.cycle)
        bench.pll._set_lock(0)

    bench.start_task(drop_lock())
    codes = scenario.fuse_codes
    expected = {0: aborted_record(0, lbist, rec.CAUSE_LOCK_LOSS), 1: trace.expect(1, codes, PLL_OBS_PERIOD_PS)}
    checks = {1: trace.check(codes, PLL_OBS_PERIOD_PS)}
    _, problems = await finish_offline(bench, scenario, expected, checks, extra_sources=1 << rec.FAULT_LOCK_LOSS)

    pll_rises = signals.edges("o_pll_req", 0, 1, session_start)
    pll_falls = signals.edges("o_pll_req", 0, 0, session_start)
    request_falls = signals.edges("o_cap_req", partition, 0, session_start)
    if not dropped:
        problems.append("lock was never dropped")
    else:
        ended = [cycle for cycle in request_falls if cycle > dropped[0]]
        if not ended or ended[0] < held_request[0] + hold_cycles:
            problems.append(f"capture request falls {request_falls}: the held handshake did not outlast the lock loss")
        else:
            falls = [cycle for cycle in pll_falls if dropped[0] < cycle < ended[0]]
            rises = [cycle for cycle in pll_rises if cycle > dropped[0]]
            if not falls:
                problems.append(f"PLL request falls {pll_falls}: not restored after the loss at {dropped[0]}")
            if not rises or not ended[0] < rises[0] <= ended[0] + RELEASE_MARGIN:
                problems.append(f"PLL request rises {pll_rises}, the aborted LBIST let go at {ended[0]}: the trace "
                                f"was not served once the requester of the event had let go")
    log.info("lock dropped %s, PLL request %s, capture request falls %s", dropped, signals.changes["o_pll_req"],
             request_falls)
    offline.conclude(bench, problems)


async def march_aborted_without_repair(dut, build, seed):
    group = 9
    bench = corner_bench(dut, seed=seed) if build == rec.DEFAULT_BUILD else Bench(dut, seed=seed, build=build)
    bench.unmeasured_counter_clocks()
    entry = MbistEntry(group, first_macro=0, last_macro=3, address_bits=6, column_bits=2, repair=False,
                       watchdog=1)
    scenario = Scenario(build)
    scenario.add(entry)
    outcome = entry.outcome(scenario, build)
    assert outcome["status"] == rec.STATUS_PASS, "the model finds a failing read"
    march_cycles = 4 * 10 * (1 << entry.address_bits)
    assert march_cycles > entry.watchdog * rec.WDOG_UNIT_CYCLES, "the march would end before its watchdog"

    await start(bench, scenario)
    expected = {0: aborted_record(0, entry, rec.CAUSE_WATCHDOG)}
    records, problems = await finish_offline(bench, scenario, expected)
    for record in records:
        log.info("detail fields %s", rec.MBIST_DETAIL.unpack(record.detail))
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def aborted_march_without_repair(dut):
    """An MBIST without repair on a fault-free group runs into its watchdog. The aborted run
    found no failing read, so its record is a timeout whose detail is all zero: no failing read
    and repair outcome 0, because outcome 3 is for a run that failed with repair not enabled."""
    await march_aborted_without_repair(dut, rec.DEFAULT_BUILD, seed=53)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def aborted_march_without_repair_reduced(dut):
    """The same aborted march in the build without the repair logic."""
    await march_aborted_without_repair(dut, rec.REDUCED_BUILD, seed=54)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def quiesce_loss_in_second_run_shift(dut):
    """On-line MBIST with repair: the first run allocates a repair, the second run finds a fault
    that appears only with that repair and allocates again. The quiesce acknowledge falls while
    that second repair is shifted into the chain, long before the slot reports completion, so
    the test is aborted by the loss: record fail with cause quiesce loss, two runs, and the
    second run's first failing read."""
    group, number = 13, 2
    bench = corner_bench(dut, seed=56)
    bench.unmeasured_counter_clocks()
    factories = {(group, number): functools.partial(LateFaultMacro, late=[march.stuck_at(0x30, 5, 1)])}
    bench.memory.factories.update(factories)
    entry = MbistEntry(group, first_macro=0, last_macro=3, address_bits=6, column_bits=2, latency=2, repair=True,
                       retry=True, offline=False, online=True, faults={number: [march.stuck_at(0x26, 70, 1)]})
    scenario = Scenario()
    scenario.add(entry)
    outcome = model_outcome(entry, scenario, factories)
    runs = outcome["run_results"]
    assert len(runs) == 2 and runs[0].new_repair and runs[1].new_repair, "the model allocates in only one run"

    await start(bench, scenario)
    await empty_offline(bench, scenario)
    memory = bench.memory
    updates_before = len(memory.updates[group])
    dropped = []

    async def drop():
        # well inside the shift that follows the second run
        await bench.until(
            lambda: len(memory.updates[group]) == updates_before + 1 and memory.chain_shifts[group] >= 200,
            100_000,
            "repair chain shift of the second run",
        )
        bench.scan.drop_ack(group)
        dropped.append(bench.cycle)

    dropper = cocotb.start_soon(drop())
    await run_online(bench, group, 100_000)
    await dropper
    records = await bench.apb.drain()
    expected = {0: rec.ResultRecord(0, rec.KIND_MBIST, group, rec.STATUS_FAIL, 2, rec.CAUSE_QUIESCE_LOSS, 1,
                                    outcome["detail"])}
    problems = compare(records, expected)
    updates = memory.updates[group][updates_before:]
    if len(updates) != 2 or not updates[0] < dropped[0] < updates[1]:
        problems.append(f"acknowledge dropped at {dropped}, chain updates {updates}: not inside the second shift")
    sources = offline.record_sources(records) | 1 << rec.FAULT_QUIESCE_LOSS
    seen = await fault_sources(bench)
    if seen != sources:
        problems.append(f"FAULT_STATUS sources {seen:#x}, expected {sources:#x}")
    log.info("acknowledge dropped at %s, chain updates %s", dropped, updates)
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=200_000 * CYCLE_NS, timeout_unit="ns")
async def watchdog_in_second_run_shift(dut):
    """Off-line MBIST with repair and retry: the first run fails on an unrepairable macro and
    allocates nothing, the second run meets a fault that appears only after the first run and
    allocates a repair, so its run end shifts the chain. The watchdog expires during that shift,
    before the slot reports completion: the record is a timeout of the second run, and the next
    entry on the same group is skipped because its target timed out."""
    group, unrepairable, late = 11, 0, 2
    address_bits, units = 6, 3
    words = 1 << address_bits
    bench = corner_bench(dut, seed=57)
    bench.unmeasured_counter_clocks()
    # March C- reads every word five times
    factories = {(group, late): functools.partial(SecondRunFaultMacro, late=[march.stuck_at(0x24, 9, 1)],
                                                   after_reads=5 * words)}
    bench.memory.factories.update(factories)
    faults = {unrepairable: [march.stuck_at(row << 2, bit, 1) for row in (1, 2, 3) for bit in range(10, 15)]}
    entry = MbistEntry(group, first_macro=0, last_macro=3, address_bits=address_bits, column_bits=2, repair=True,
                       retry=True, watchdog=units, faults=faults)
    # the bench keeps one geometry and fault list per group, so the follower repeats them
    follower = MbistEntry(group, first_macro=5, last_macro=5, address_bits=address_bits, column_bits=2, faults=faults)
    scenario = Scenario()
    scenario.add(entry)
    scenario.add(follower)
    outcome = model_outcome(entry, scenario, factories)
    runs = outcome["run_results"]
    assert len(runs) == 2 and not runs[0].new_repair and runs[1].new_repair, "the model does not repair in run 2"

    signals = SignalLog(bench, ("o_mem_test",)).start()
    await start(bench, scenario)
    session_start = bench.cycle
    expected = {
        0: rec.ResultRecord(0, rec.KIND_MBIST, group, rec.STATUS_TIMEOUT, 2, rec.CAUSE_WATCHDOG, 0, outcome["detail"]),
        1: rec.ResultRecord(1, rec.KIND_MBIST, group, rec.STATUS_SKIPPED, 0, rec.CAUSE_TARGET_TIMED_OUT, 0, 0),
    }
    _, problems = await finish_offline(bench, scenario, expected)

    # the expiry must fall between the last access of the second run and its chain update
    rises = signals.edges("o_mem_test", group, 1, session_start)
    falls = signals.edges("o_mem_test", group, 0, session_start)
    updates = bench.memory.updates[group]
    if len(falls) >= 2:
        updates = [cycle for cycle in updates if cycle > falls[1]]
    if len(rises) < 2 or len(falls) < 2 or not updates:
        problems.append(f"group test windows {rises}/{falls}, chain updates {updates}: no second run with a shift")
    else:
        expiry = rises[1] + units * rec.WDOG_UNIT_CYCLES
        if not falls[1] < expiry < updates[0]:
            problems.append(f"watchdog expiry near {expiry} is not inside the shift from {falls[1]} to {updates[0]}")
        log.info("second run from %d, accesses end %d, expiry near %d, chain update %d", rises[1], falls[1], expiry,
                 updates[0])
    offline.conclude(bench, problems)
