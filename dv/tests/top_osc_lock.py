import logging

import cocotb

from env import offline
from env.bench import Bench
from env.clocks import small_counts
from env.corner_session import empty_offline, fault_sources, run_online, start, with_online
from env.scenario import Scenario, TraceEntry, TrimEntry, osc_detail_check
from env.scoreboard import compare
from model import records as rec
from model import trace
from model import trim as trim_model

CYCLE_NS = 2.5
LOCK_TIMEOUT_UNITS = 2
LOCK_TIMEOUT_CYCLES = LOCK_TIMEOUT_UNITS * rec.WDOG_UNIT_CYCLES
FUSE_CODES = (5, 70, 9)
log = logging.getLogger("cocotb.osc_lock")


def lock_scenario():
    scenario = Scenario(lock_timeout=LOCK_TIMEOUT_UNITS)
    scenario.fuse_codes = FUSE_CODES
    scenario.trim_table = [7 + (coarse % 4) for coarse in range(rec.TRIM_TABLE_ENTRIES)]
    return scenario


def timed_out_trace(bench, index, entry, codes, online=0):
    """Record and detail check of a trace ended by the lock timeout, from the trace model over
    the oscillator counts of the codes in use."""
    count = bench.osc.expected_count(*codes)
    result = trace.run_trace_desc(
        entry.desc(), lambda source, _: round(count) if source == trace.OSC else trace.LOCK_TIMEOUT, codes
    )
    wanted = rec.OSC_DETAIL.unpack(result.detail())
    fields = (wanted["coarse"], wanted["fine"], wanted["temp"], wanted["windows"])
    return result.record(index, online), osc_detail_check(count, "filtered count", "oscillator clock", fields)


def trim_detail_check(bench, scenario, entry):
    return entry.check(bench.osc, scenario.trim_table, scenario.fuse_codes[2])


async def trim_output_problems(bench, codes, when):
    dut = bench.dut
    problems = []
    ports = (dut.o_trim_coarse.value.to_unsigned(), dut.o_trim_fine.value.to_unsigned(),
             dut.o_trim_temp.value.to_unsigned())
    if ports != codes:
        problems.append(f"{when}: trim outputs {ports}, expected {codes}")
    status = rec.TRIM_STATUS_LAYOUT.unpack(await bench.apb.read(rec.REG_TRIM_STATUS))
    if (status["coarse"], status["fine"], status["temp"]) != codes:
        problems.append(f"{when}: TRIM_STATUS {status}, expected {codes}")
    return problems


def pll_request_problems(bench, since, requests):
    """Every PLL request since a cycle falls at the lock timeout, one per trace, and none is
    left up."""
    changes = [(cycle, value) for cycle, value in bench.lines.changes["o_pll_req"] if cycle >= since]
    rises = [cycle for cycle, value in changes if value]
    falls = [cycle for cycle, value in changes if not value]
    problems = []
    if len(rises) != requests or len(falls) != requests:
        problems.append(f"PLL request changes {changes}, expected {requests} requests")
        return problems
    for rise, fall in zip(rises, falls):
        # qualification restarts at every low lock cycle, so the timer runs from the request
        if not LOCK_TIMEOUT_CYCLES <= fall - rise <= LOCK_TIMEOUT_CYCLES + 16:
            problems.append(f"PLL request from {rise} to {fall}, lock timeout is {LOCK_TIMEOUT_CYCLES} cycles")
    if bench.lines.level("o_pll_req"):
        problems.append("PLL request still up")
    return problems


@cocotb.test(timeout_time=400_000 * CYCLE_NS, timeout_unit="ns")
async def offline_trace_lock_timeout(dut):
    """Two off-line traces with a PLL that never locks. Each ends at its lock timeout, long
    before its watchdog, as skipped with cause lock timeout. The trim outputs stay at the fuse
    codes, the lock-timeout fault is set, and the second trace requests the PLL afresh."""
    bench = Bench(dut, seed=71)
    bench.unmeasured_counter_clocks(oscillator=False)
    bench.pll.mode = "never"
    scenario = lock_scenario()
    first = TraceEntry(window=256, samples=3, watchdog=64)
    second = TraceEntry(window=256, samples=4, watchdog=64)
    scenario.add(first)
    scenario.add(second)
    assert first.watchdog * rec.WDOG_UNIT_CYCLES > 8 * LOCK_TIMEOUT_CYCLES, "the watchdog would end the traces first"

    await offline.start(bench, scenario)
    await offline.wait_boot(bench, 20_000)
    session_start = bench.cycle
    await offline.wait_idle(bench, 60_000)
    problems = pll_request_problems(bench, session_start, 2)
    problems += await trim_output_problems(bench, FUSE_CODES, "after the session")

    expected = {}
    checks = {}
    for index, entry in enumerate((first, second)):
        expected[index], checks[index] = timed_out_trace(bench, index, entry, FUSE_CODES)
    _, session_problems = await offline.finish_session(
        bench, scenario, expected, checks, extra_sources=1 << rec.FAULT_LOCK_TIMEOUT
    )
    problems += session_problems
    offline.conclude(bench, problems)


@cocotb.test(timeout_time=1_500_000 * CYCLE_NS, timeout_unit="ns")
async def online_trace_lock_timeout(dut):
    """On-line clock session of a trim and a trace with a PLL that never locks. The trim
    passes and sets its codes, the trace ends at its lock timeout as skipped, and the trim
    outputs keep the trimmed codes, because a trace never changes them. A second session with
    a PLL that locks passes both."""
    bench = Bench(dut, seed=72)
    small_counts(bench)
    bench.pll.mode = "never"
    scenario = lock_scenario()
    trim = TrimEntry(target_count=400, window=256, reciprocal=683, tolerance=6, offline=False, online=True)
    trace_entry = TraceEntry(window=256, samples=3, watchdog=64, offline=False, online=True)
    scenario.add(trim)
    scenario.add(trace_entry)
    trim.find_robust_target(bench.osc, scenario.trim_table, scenario.fuse_codes[2])
    prediction = trim.prediction(bench.osc, scenario.trim_table, scenario.fuse_codes[2])
    assert prediction.passed, "the model trim does not pass"
    trimmed = (prediction.coarse, prediction.fine, prediction.temp)
    assert trimmed != FUSE_CODES, "the trim would not move the codes"

    await start(bench, scenario)
    await empty_offline(bench, scenario)

    # PLL never locks
    session_start = bench.cycle
    await run_online(bench, rec.ONLINE_TARGET_CLOCK, 120_000)
    problems = pll_request_problems(bench, session_start, 1)
    outputs = trim_model.outputs_after(rec.KIND_TRACE, trimmed, FUSE_CODES)
    problems += await trim_output_problems(bench, outputs, "after the lock timeout")
    records = await bench.apb.drain()
    skipped, skipped_check = timed_out_trace(bench, 1, trace_entry, trimmed)
    expected = with_online({0: trim.expect(0, scenario, bench.osc, scenario.fuse_codes), 1: skipped})
    checks = {0: trim_detail_check(bench, scenario, trim), 1: skipped_check}
    problems += compare(records, expected, checks)
    sources = await fault_sources(bench)
    if sources != 1 << rec.FAULT_LOCK_TIMEOUT:
        problems.append(f"FAULT_STATUS sources {sources:#x}, expected only the lock timeout")
    if bench.lines.level("o_fault_rec") != 1:
        problems.append("o_fault_rec low with the lock-timeout fault set")
    await bench.apb.write(rec.REG_FAULT_STATUS, sources)

    # the PLL locks again, and the same session passes
    bench.pll.mode = "normal"
    session_start = bench.cycle
    await run_online(bench, rec.ONLINE_TARGET_CLOCK, 120_000)
    records = await bench.apb.drain()
    expected = with_online(
        {0: trim.expect(0, scenario, bench.osc, scenario.fuse_codes),
         1: trace_entry.expect(1, trimmed, bench.pll_obs_period_ps)}
    )
    checks = {0: trim_detail_check(bench, scenario, trim), 1: trace_entry.check(trimmed, bench.pll_obs_period_ps)}
    problems += compare(records, expected, checks)
    problems += await trim_output_problems(bench, trimmed, "after the second session")
    sources = await fault_sources(bench)
    if sources:
        problems.append(f"FAULT_STATUS sources {sources:#x} after a passing session")
    offline.conclude(bench, problems)
